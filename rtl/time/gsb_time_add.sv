// ============================================================================
// gsb_time_add.sv : pipelined segmented adder for wide times
// ============================================================================

module gsb_time_add #(
    parameter int unsigned WIDTH    = 80,
    parameter int unsigned SEGMENTS = 3,
    parameter bit          RESET    = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned SEG_W = (WIDTH + SEGMENTS - 1) / SEGMENTS;

  // Segment s is added in stage s with the registered carry of segment s - 1.
  // Upper operand bits ride along so every segment sees inputs of one cycle,
  // and sum appears SEGMENTS cycles after its operands. With RESET every
  // stage clears to zero, for sums that are used without a valid flag.
  for (genvar s = 0; s < SEGMENTS; s++) begin : g_stage
    localparam int unsigned LO = s * SEG_W;
    localparam int unsigned HI = ((s + 1) * SEG_W < WIDTH) ? (s + 1) * SEG_W - 1 : WIDTH - 1;
    localparam int unsigned SW = HI - LO + 1;
    localparam bit LAST = (HI + 1 >= WIDTH);

    logic [  HI:0] result_q;
    logic [SW-1:0] seg_a;
    logic [SW-1:0] seg_b;
    logic          seg_carry;
    logic [SW-1:0] seg_low;
    logic [  HI:0] result_next;

    if (s == 0) begin : g_first
      assign seg_a       = a[HI:LO];
      assign seg_b       = b[HI:LO];
      assign seg_carry   = carry_in;
      assign result_next = seg_low;
    end else begin : g_next
      assign seg_a       = g_stage[s-1].g_upper.upper_a_q[HI:LO];
      assign seg_b       = g_stage[s-1].g_upper.upper_b_q[HI:LO];
      assign seg_carry   = g_stage[s-1].g_upper.carry_q;
      assign result_next = {seg_low, g_stage[s-1].result_q};
    end

    if (RESET) begin : g_result_reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          result_q <= '0;
        end else begin
          result_q <= result_next;
        end
      end
    end else begin : g_result
      always_ff @(posedge clk) begin
        result_q <= result_next;
      end
    end

    if (LAST) begin : g_top
      assign seg_low = seg_a + seg_b + SW'(seg_carry);
    end else begin : g_upper
      // operands still to be added, and the carry into them
      logic [        SW:0] seg_sum;
      logic                carry_q;
      logic [WIDTH-1:HI+1] upper_a_q;
      logic [WIDTH-1:HI+1] upper_b_q;
      logic [WIDTH-1:HI+1] upper_a_next;
      logic [WIDTH-1:HI+1] upper_b_next;

      assign seg_sum = {1'b0, seg_a} + {1'b0, seg_b} + (SW + 1)'(seg_carry);
      assign seg_low = seg_sum[SW-1:0];

      if (s == 0) begin : g_from_input
        assign upper_a_next = a[WIDTH-1:HI+1];
        assign upper_b_next = b[WIDTH-1:HI+1];
      end else begin : g_from_stage
        assign upper_a_next = g_stage[s-1].g_upper.upper_a_q[WIDTH-1:HI+1];
        assign upper_b_next = g_stage[s-1].g_upper.upper_b_q[WIDTH-1:HI+1];
      end

      if (RESET) begin : g_upper_reset
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            upper_a_q <= '0;
            upper_b_q <= '0;
            carry_q   <= 1'b0;
          end else begin
            upper_a_q <= upper_a_next;
            upper_b_q <= upper_b_next;
            carry_q   <= seg_sum[SW];
          end
        end
      end else begin : g_upper_free
        always_ff @(posedge clk) begin
          upper_a_q <= upper_a_next;
          upper_b_q <= upper_b_next;
          carry_q   <= seg_sum[SW];
        end
      end
    end
  end

  assign sum = g_stage[SEGMENTS-1].result_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Stages that a reset cleared hold no sum of earlier operands, so the check
  // starts SEGMENTS cycles after the reset ends.
  logic [SEGMENTS-1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= SEGMENTS'({settled_q, 1'b1});
    end
  end

  a_sum_of_operands :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q[SEGMENTS-1] |-> sum == $past(
      a + b + WIDTH'(carry_in), SEGMENTS
  ));
`endif

endmodule
