// ============================================================================
// tb_port_commit.sv : commits a few cycles apart at one port
// ============================================================================

module tb_port_commit;

  port_bench u_bench ();

endmodule
