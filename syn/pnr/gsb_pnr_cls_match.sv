// ============================================================================
// gsb_pnr_cls_match.sv : layout top of the classifier rule match
// ============================================================================

module gsb_pnr_cls_match
  import gsb_pkg::*;
  import gsb_cls_pkg::*;
#(
    parameter  gsb_cfg_t    CFG = GSB_CFG_FULL,
    localparam int unsigned NR  = CFG.num_rules
) (
    input logic clk,
    input logic rst_n,

    // Active rule set
    input logic        [NR-1:0][RULE_KEY_W-1:0] rule_value,
    input logic        [NR-1:0][RULE_KEY_W-1:0] rule_mask,
    input logic        [NR-1:0]                 rule_valid,
    input cls_result_t [NR-1:0]                 rule_result,

    input logic                         in_valid,
    input cls_rule_key_t                in_key,
    input cls_meta_t                    in_meta,
    input logic          [   WIN_W-1:0] in_data,
    input logic          [OFFSET_W-1:0] in_payload,

    output logic                         out_valid,
    output cls_meta_t                    out_meta,
    output logic        [     WIN_W-1:0] out_data,
    output logic        [  OFFSET_W-1:0] out_payload,
    output logic                         out_hit,
    output logic        [RULE_IDX_W-1:0] out_rule,
    output cls_result_t                  out_result
);

  // The flow cannot set a type parameter, so the side fields that
  // gsb_classifier passes through the match are declared here again in the
  // same order. Keep both in step.
  typedef struct packed {
    cls_meta_t           meta;
    logic [WIN_W-1:0]    data;
    logic [OFFSET_W-1:0] payload;
  } match_side_t;

  match_side_t in_side;
  match_side_t out_side;

  assign in_side = '{meta: in_meta, data: in_data, payload: in_payload};
  assign out_meta = out_side.meta;
  assign out_data = out_side.data;
  assign out_payload = out_side.payload;

  gsb_cls_match #(
      .NUM_RULES(NR),
      .side_t   (match_side_t)
  ) u_match (
      .clk        (clk),
      .rst_n      (rst_n),
      .rule_value (rule_value),
      .rule_mask  (rule_mask),
      .rule_valid (rule_valid),
      .rule_result(rule_result),
      .in_valid   (in_valid),
      .in_key     (in_key),
      .in_side    (in_side),
      .out_valid  (out_valid),
      .out_side   (out_side),
      .out_hit    (out_hit),
      .out_rule   (out_rule),
      .out_result (out_result)
  );

endmodule
