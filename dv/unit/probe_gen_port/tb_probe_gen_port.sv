// ============================================================================
// tb_probe_gen_port.sv : probe generator through the port front end
// ============================================================================

module tb_probe_gen_port;

  tb_probe_gen_tx #(.USE_PORT(1'b1)) u_bench ();

endmodule
