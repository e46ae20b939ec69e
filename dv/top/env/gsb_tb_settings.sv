// ============================================================================
// gsb_tb_settings.sv : map commit waits and port settings in a frame
// ============================================================================

class gsb_settings_test extends gsb_corr_load_test;

  function new(gsb_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      default: super.run(name);
    endcase
  endtask
endclass
