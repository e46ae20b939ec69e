// ============================================================================
// gsb_tb_corr_load.sv : age limit and one-key load scenarios
// ============================================================================

class gsb_corr_load_test extends gsb_backstep_test;

  function new(gsb_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      default: super.run(name);
    endcase
  endtask
endclass
