// ============================================================================
// gsb_cls_key.sv : profile field extraction and key hash
// ============================================================================

module gsb_cls_key
  import gsb_pkg::*;
  import gsb_cls_pkg::*;
#(
    parameter int unsigned NUM_PROFILES = 16
) (
    input logic clk,
    input logic rst_n,

    // Active profiles
    input cls_profile_t [NUM_PROFILES-1:0] profile,

    input logic                         in_valid,
    input cls_meta_t                    in_meta,
    input logic        [     WIN_W-1:0] in_data,
    input logic        [  OFFSET_W-1:0] in_payload,
    input logic                         in_hit,
    input logic        [RULE_IDX_W-1:0] in_rule,
    input cls_result_t                  in_result,

    output logic      out_valid,
    output gsb_desc_t out_desc,
    output logic      out_miss,
    output logic      out_demote
);

  localparam int unsigned WORD_SEL_W = $clog2(WIN_WORDS);
  localparam int unsigned PAIR_W = 2 * XGMII_DATA_W;

  // Fields common to every stage
  typedef struct packed {
    cls_meta_t             meta;
    logic                  hit;
    logic [RULE_IDX_W-1:0] rule;
    cls_result_t           result;
  } frame_t;

  // --------------------------------------------------------------------------
  // Stage A: field ranges
  // --------------------------------------------------------------------------
  cls_profile_t                                         selected;
  logic         [FIELDS_PER_PROF-1:0][     START_W-1:0] field_start;
  logic         [FIELDS_PER_PROF-1:0][     START_W-1:0] field_end;
  logic         [FIELDS_PER_PROF-1:0][FIELD_SIZE_W-1:0] field_size;
  logic         [FIELDS_PER_PROF-1:0]                   field_used;
  logic         [FIELDS_PER_PROF-1:0]                   field_ok;
  logic                                                 keyed_role;

  assign selected   = profile[in_result.profile];
  assign keyed_role = in_hit && (in_result.role == ROLE_TICK || in_result.role == ROLE_ORDER);

  always_comb begin
    for (int f = 0; f < FIELDS_PER_PROF; f++) begin
      field_used[f] = (selected[f].size != '0);
      field_size[f]  = (selected[f].size > FIELD_SIZE_W'(FIELD_BYTES)) ?
          FIELD_SIZE_W'(FIELD_BYTES) : selected[f].size;
      field_start[f] = START_W'(in_payload) + START_W'(selected[f].offset);
      field_end[f] = field_start[f] + START_W'(field_size[f]);
      field_ok[f]    = !field_used[f] || ((field_end[f] <= START_W'(WIN_BYTES)) &&
          (!in_meta.ended || (LEN_W'(field_end[f]) + LEN_W'(FCS_BYTES) <= in_meta.length)));
    end
  end

  logic                                           a_valid_q;
  frame_t                                         a_frame_q;
  logic   [          WIN_W-1:0]                   a_data_q;
  logic   [FIELDS_PER_PROF-1:0][   WIN_CNT_W-2:0] a_start_q;
  logic   [FIELDS_PER_PROF-1:0][FIELD_SIZE_W-1:0] a_size_q;
  logic   [FIELDS_PER_PROF-1:0][       KEY_W-1:0] a_mask_q;
  logic                                           a_demote_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_frame_q.meta   <= in_meta;
      a_frame_q.hit    <= in_hit;
      a_frame_q.rule   <= in_rule;
      a_frame_q.result <= in_result;
      a_data_q         <= in_data;
      a_demote_q       <= keyed_role && !(&field_ok);
      for (int f = 0; f < FIELDS_PER_PROF; f++) begin
        a_start_q[f] <= field_start[f][WIN_CNT_W-2:0];
        // An out-of-range field of a probe frame adds zero to its key
        a_size_q[f]  <= field_ok[f] ? field_size[f] : '0;
        a_mask_q[f]  <= selected[f].mask;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage B: two window words per field
  // --------------------------------------------------------------------------
  logic [FIELDS_PER_PROF-1:0][PAIR_W-1:0] word_pair;

  always_comb begin
    for (int f = 0; f < FIELDS_PER_PROF; f++) begin
      word_pair[f] = '0;
      for (int w = 0; w < WIN_WORDS; w++) begin
        if (a_start_q[f][WIN_CNT_W-2:3] == WORD_SEL_W'(w)) begin
          word_pair[f][XGMII_DATA_W-1:0] = a_data_q[XGMII_DATA_W*w+:XGMII_DATA_W];
          if (w + 1 < WIN_WORDS) begin
            word_pair[f][PAIR_W-1:XGMII_DATA_W] = a_data_q[XGMII_DATA_W*(w+1)+:XGMII_DATA_W];
          end
        end
      end
    end
  end

  logic                                           b_valid_q;
  frame_t                                         b_frame_q;
  logic   [FIELDS_PER_PROF-1:0][      PAIR_W-1:0] b_pair_q;
  logic   [FIELDS_PER_PROF-1:0][             2:0] b_lane_q;
  logic   [FIELDS_PER_PROF-1:0][FIELD_SIZE_W-1:0] b_size_q;
  logic   [FIELDS_PER_PROF-1:0][       KEY_W-1:0] b_mask_q;
  logic                                           b_demote_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_frame_q  <= a_frame_q;
      b_demote_q <= a_demote_q;
      b_pair_q   <= word_pair;
      b_size_q   <= a_size_q;
      b_mask_q   <= a_mask_q;
      for (int f = 0; f < FIELDS_PER_PROF; f++) begin
        b_lane_q[f] <= a_start_q[f][2:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage C: byte alignment, big-endian value, mask
  // --------------------------------------------------------------------------
  logic [FIELDS_PER_PROF-1:0][KEY_W-1:0] field_bytes;
  logic [FIELDS_PER_PROF-1:0][KEY_W-1:0] field_value;

  always_comb begin
    for (int f = 0; f < FIELDS_PER_PROF; f++) begin
      field_bytes[f] = '0;
      for (int l = 0; l < WORD_BYTES; l++) begin
        if (b_lane_q[f] == 3'(l)) begin
          // byte j of the field is the most significant first
          for (int j = 0; j < FIELD_BYTES; j++) begin
            field_bytes[f][KEY_W-1-8*j-:8] = b_pair_q[f][8*(l+j)+:8];
          end
        end
      end
      if (b_size_q[f] == '0) begin
        field_value[f] = '0;
      end else begin
        field_value[f] = (field_bytes[f] >> (8 * (FIELD_BYTES - int'(b_size_q[f])))) & b_mask_q[f];
      end
    end
  end

  logic                                    c_valid_q;
  frame_t                                  c_frame_q;
  logic   [FIELDS_PER_PROF-1:0][KEY_W-1:0] c_value_q;
  logic                                    c_demote_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      c_frame_q  <= b_frame_q;
      c_demote_q <= b_demote_q;
      c_value_q  <= field_value;
    end
  end

  // --------------------------------------------------------------------------
  // Stage D: combine and round A
  // --------------------------------------------------------------------------
  logic               d_valid_q;
  frame_t             d_frame_q;
  logic   [KEY_W-1:0] d_mix_q;
  logic               d_demote_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid_q) begin
      d_frame_q  <= c_frame_q;
      d_demote_q <= c_demote_q;
      d_mix_q    <= cls_round_a(cls_combine(c_value_q));
    end
  end

  // --------------------------------------------------------------------------
  // Stage E: round B and descriptor
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= d_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      out_desc.port  <= d_frame_q.meta.port;
      out_desc.tag   <= d_frame_q.meta.tag;
      out_desc.role  <= d_demote_q ? ROLE_IGNORE : d_frame_q.result.role;
      out_desc.group <= d_frame_q.result.group;
      out_desc.rule  <= d_frame_q.rule;
      out_desc.key   <= cls_round_b(d_mix_q);
      out_desc.ts    <= d_frame_q.meta.ts;
      out_desc.gen   <= d_frame_q.meta.gen;
      out_desc.probe <= d_frame_q.meta.probe;
      out_miss       <= !d_frame_q.hit;
      out_demote     <= d_demote_q;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_demote_only_keyed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_demote |-> !out_miss);
`endif

endmodule
