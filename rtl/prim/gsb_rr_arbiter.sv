// ============================================================================
// gsb_rr_arbiter.sv : round-robin arbiter, rotates on accept
// ============================================================================

module gsb_rr_arbiter #(
    parameter  int N  = 4,
    localparam int IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic [ N-1:0] req,
    input  logic          accept,
    output logic [ N-1:0] grant,
    output logic [IW-1:0] grant_index,
    output logic          grant_valid
);

  // Priority mask: bit i set when requester i is at or after the pointer
  logic [N-1:0] eligible_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  function automatic logic [N-1:0] first_one(logic [N-1:0] vector);
    logic [N-1:0] result;
    logic         seen;
    result = '0;
    seen   = 1'b0;
    for (int i = 0; i < N; i++) begin
      result[i] = vector[i] && !seen;
      seen      = seen || vector[i];
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Grant
  // --------------------------------------------------------------------------
  assign masked_req   = req & eligible_q;
  assign masked_grant = first_one(masked_req);
  assign plain_grant  = first_one(req);
  assign grant        = (masked_req != '0) ? masked_grant : plain_grant;
  assign grant_valid  = (req != '0);

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = grant_index | IW'(i);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Priority update
  // --------------------------------------------------------------------------
  // The new mask holds every requester strictly after the granted one, so the
  // granted requester drops to the lowest priority.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '1;
    end else if (accept && grant_valid) begin
      for (int i = 0; i < N; i++) begin
        eligible_q[i] <= (IW'(i) > grant_index);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_when_request :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (grant != '0));

  a_grant_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);
`endif

endmodule
