// ============================================================================
// gsb_cls_match.sv : ternary rule match and priority tree
// ============================================================================

module gsb_cls_match
  import gsb_pkg::*;
  import gsb_cls_pkg::*;
#(
    parameter int unsigned NUM_RULES = 256,
    parameter type         side_t    = logic
) (
    input logic clk,
    input logic rst_n,

    // Active rule set
    input logic        [NUM_RULES-1:0][RULE_KEY_W-1:0] rule_value,
    input logic        [NUM_RULES-1:0][RULE_KEY_W-1:0] rule_mask,
    input logic        [NUM_RULES-1:0]                 rule_valid,
    input cls_result_t [NUM_RULES-1:0]                 rule_result,

    input logic          in_valid,
    input cls_rule_key_t in_key,
    input side_t         in_side,

    output logic                         out_valid,
    output side_t                        out_side,
    output logic                         out_hit,
    output logic        [RULE_IDX_W-1:0] out_rule,
    output cls_result_t                  out_result
);

  localparam int unsigned NUM_LEAVES = NUM_RULES / RULES_PER_LEAF;

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------
  logic [NUM_RULES-1:0] hit;

  always_comb begin
    for (int r = 0; r < NUM_RULES; r++) begin
      hit[r] = rule_valid[r] && (((in_key ^ rule_value[r]) & rule_mask[r]) == '0);
    end
  end

  logic                  cmp_valid_q;
  side_t                 cmp_side_q;
  logic  [NUM_RULES-1:0] cmp_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      cmp_side_q <= in_side;
      cmp_hit_q  <= hit;
    end
  end

  // --------------------------------------------------------------------------
  // Leaf priority, 16 rules each
  // --------------------------------------------------------------------------
  logic        [NUM_LEAVES-1:0]                 leaf_any;
  logic        [NUM_LEAVES-1:0][LEAF_IDX_W-1:0] leaf_index;
  cls_result_t [NUM_LEAVES-1:0]                 leaf_result;

  always_comb begin
    for (int g = 0; g < NUM_LEAVES; g++) begin
      leaf_any[g]    = 1'b0;
      leaf_index[g]  = '0;
      leaf_result[g] = '0;
      for (int i = RULES_PER_LEAF - 1; i >= 0; i--) begin
        if (cmp_hit_q[g*RULES_PER_LEAF+i]) begin
          leaf_any[g]    = 1'b1;
          leaf_index[g]  = LEAF_IDX_W'(i);
          leaf_result[g] = rule_result[g*RULES_PER_LEAF+i];
        end
      end
    end
  end

  logic                                         leaf_valid_q;
  side_t                                        leaf_side_q;
  logic        [NUM_LEAVES-1:0]                 leaf_any_q;
  logic        [NUM_LEAVES-1:0][LEAF_IDX_W-1:0] leaf_index_q;
  cls_result_t [NUM_LEAVES-1:0]                 leaf_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_valid_q <= 1'b0;
    end else begin
      leaf_valid_q <= cmp_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_valid_q) begin
      leaf_side_q   <= cmp_side_q;
      leaf_any_q    <= leaf_any;
      leaf_index_q  <= leaf_index;
      leaf_result_q <= leaf_result;
    end
  end

  // --------------------------------------------------------------------------
  // Root priority over the leaves
  // --------------------------------------------------------------------------
  logic                         root_hit;
  logic        [RULE_IDX_W-1:0] root_rule;
  cls_result_t                  root_result;

  always_comb begin
    root_hit    = 1'b0;
    root_rule   = '0;
    root_result = '0;
    for (int g = NUM_LEAVES - 1; g >= 0; g--) begin
      if (leaf_any_q[g]) begin
        root_hit    = 1'b1;
        root_rule   = RULE_IDX_W'(g * RULES_PER_LEAF) | RULE_IDX_W'(leaf_index_q[g]);
        root_result = leaf_result_q[g];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= leaf_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_valid_q) begin
      out_side   <= leaf_side_q;
      out_hit    <= root_hit;
      out_rule   <= root_rule;
      out_result <= root_hit ? root_result : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NUM_RULES % RULES_PER_LEAF == 0 && NUM_RULES <= (1 << RULE_IDX_W))
    else $fatal(1, "gsb_cls_match: NUM_RULES must be a multiple of 16, at most 256");
  end

  a_miss_is_ignore :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_hit |-> out_result.role == ROLE_IGNORE && out_rule == '0);
`endif

endmodule
