// ============================================================================
// gsb_reset_sync.sv : reset synchronizer, async assert, sync release
// ============================================================================

module gsb_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // The last stage is kept apart from the chain because it drives
  // asynchronous resets, while the chain is only ever sampled.
  logic [STAGES-2:0] chain_q;
  logic              release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q   <= '0;
      release_q <= 1'b0;
    end else begin
      chain_q[0] <= 1'b1;
      for (int i = 1; i < STAGES - 1; i++) begin
        chain_q[i] <= chain_q[i-1];
      end
      release_q <= chain_q[STAGES-2];
    end
  end

  // The raw reset is ANDed in, which the asynchronous clear does anyway in
  // silicon. In simulation it holds the output low from time 0, before the
  // first clock edge has cleared the flops from their random initial values.
  assign rst_sync_n = release_q && rst_n;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "gsb_reset_sync: STAGES must be at least 2");
  end

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_sync_n
  ) |-> $past(
      chain_q[STAGES-2]
  ));
`endif

endmodule
