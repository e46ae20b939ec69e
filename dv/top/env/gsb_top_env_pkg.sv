// ============================================================================
// gsb_top_env_pkg.sv : top-level model, scoreboard and tests
// ============================================================================

package gsb_top_env_pkg;

  import gsb_pkg::*;
  import gsb_tb_pkg::*;
  import gsb_regs_pkg::*;

  function automatic logic [19:0] reg_addr(logic [31:0] block, logic [31:0] offset);
    return 20'(block + offset);
  endfunction

  `include "gsb_tb_items.sv"
  `include "gsb_tb_random.sv"
  `include "gsb_tb_coverage.sv"
  `include "gsb_tb_monitor.sv"
  `include "gsb_tb_env.sv"
  `include "gsb_tb_model.sv"
  `include "gsb_tb_scoreboard.sv"
  `include "gsb_tb_tests.sv"
  `include "gsb_tb_ingress.sv"
  `include "gsb_tb_stress.sv"
  `include "gsb_tb_access.sv"
  `include "gsb_tb_regmap.sv"
  `include "gsb_tb_reset.sv"
  `include "gsb_tb_status.sv"
  `include "gsb_tb_backstep.sv"
  `include "gsb_tb_corr_load.sv"
  `include "gsb_tb_bad_ticks.sv"
  `include "gsb_tb_settings.sv"

endpackage
