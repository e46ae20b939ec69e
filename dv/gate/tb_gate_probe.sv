// ============================================================================
// tb_gate_probe.sv : probe testbench enabled on its own
// ============================================================================

module tb_gate_probe;

  tb_top_probe u_probe (.enable(1'b1));

endmodule
