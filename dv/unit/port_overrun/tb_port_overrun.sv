// ============================================================================
// tb_port_overrun.sv : record FIFO held at a generation marker
// ============================================================================

module tb_port_overrun;

  port_bench u_bench ();

endmodule
