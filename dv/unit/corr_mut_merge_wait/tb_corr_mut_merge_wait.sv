// ============================================================================
// tb_corr_mut_merge_wait.sv : correlator with a four-entry bank queue
// ============================================================================

module tb_corr_mut_merge_wait;
  import gsb_pkg::*;

  // A four-entry bank queue brings a lost issue cycle of a bank to the
  // descriptor intake within a short burst
  function automatic gsb_cfg_t shallow_queue();
    gsb_cfg_t cfg;
    cfg                  = GSB_CFG_SMALL;
    cfg.bank_queue_depth = 4;
    return cfg;
  endfunction

  corr_env #(.CFG(shallow_queue())) u_env ();

endmodule
