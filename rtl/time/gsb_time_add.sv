// ============================================================================
// gsb_time_add.sv : pipelined segmented adder for wide times
// ============================================================================

module gsb_time_add #(
    parameter int unsigned WIDTH    = 80,
    parameter int unsigned SEGMENTS = 3
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned SEG_W = (WIDTH + SEGMENTS - 1) / SEGMENTS;

  // Segment s is added in stage s with the registered carry of segment s - 1.
  // Upper operand bits ride along so every segment sees inputs of one cycle,
  // and sum appears SEGMENTS cycles after its operands.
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

    always_ff @(posedge clk) begin
      result_q <= result_next;
    end

    if (LAST) begin : g_top
      assign seg_low = seg_a + seg_b + SW'(seg_carry);
    end else begin : g_upper
      // operands still to be added, and the carry into them
      logic [        SW:0] seg_sum;
      logic                carry_q;
      logic [WIDTH-1:HI+1] upper_a_q;
      logic [WIDTH-1:HI+1] upper_b_q;

      assign seg_sum = {1'b0, seg_a} + {1'b0, seg_b} + (SW + 1)'(seg_carry);
      assign seg_low = seg_sum[SW-1:0];

      if (s == 0) begin : g_from_input
        always_ff @(posedge clk) begin
          upper_a_q <= a[WIDTH-1:HI+1];
          upper_b_q <= b[WIDTH-1:HI+1];
        end
      end else begin : g_from_stage
        always_ff @(posedge clk) begin
          upper_a_q <= g_stage[s-1].g_upper.upper_a_q[WIDTH-1:HI+1];
          upper_b_q <= g_stage[s-1].g_upper.upper_b_q[WIDTH-1:HI+1];
        end
      end

      always_ff @(posedge clk) begin
        carry_q <= seg_sum[SW];
      end
    end
  end

  assign sum = g_stage[SEGMENTS-1].result_q;

endmodule
