// ============================================================================
// gsb_cls_regs.sv : classifier registers, shadow and active rule sets
// ============================================================================

module gsb_cls_regs
  import gsb_pkg::*;
  import gsb_cls_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    // Barrier copy and status
    input logic                         copy,
    input logic                         barrier_pending,
    input logic [CLS_BARRIER_CNT_W-1:0] barrier_count,
    input logic [        MAX_PORTS-1:0] arrived,
    input logic [            GEN_W-1:0] barrier_gen,
    input logic [            GEN_W-1:0] active_gen,

    // Counter events, one cycle each
    input logic [CLS_NUM_COUNTERS-1:0] count_event,

    // Active set
    output logic         [   CFG.num_rules-1:0][RULE_KEY_W-1:0] rule_value,
    output logic         [   CFG.num_rules-1:0][RULE_KEY_W-1:0] rule_mask,
    output logic         [   CFG.num_rules-1:0]                 rule_valid,
    output cls_result_t  [   CFG.num_rules-1:0]                 rule_result,
    output cls_profile_t [CFG.num_profiles-1:0]                 profile
);

  localparam int unsigned NR = CFG.num_rules;
  localparam int unsigned NPROF = CFG.num_profiles;
  localparam int unsigned RULE_SEL_W = 8;
  localparam int unsigned RULE_SLOT_W = (NR > 1) ? $clog2(NR) : 1;
  localparam int unsigned WORD_SEL_W = 4;
  localparam int unsigned PROF_SEL_W = 4;
  localparam int unsigned FIELD_SEL_W = 2;
  localparam int unsigned COUNTER_W = 32;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  logic [           15:0] offset;
  logic                   is_rule;
  logic                   is_profile;
  logic [ RULE_SEL_W-1:0] rule_index;
  logic [RULE_SLOT_W-1:0] rule_slot;
  logic [ WORD_SEL_W-1:0] rule_word;
  logic [ PROF_SEL_W-1:0] profile_index;
  logic [FIELD_SEL_W-1:0] field_index;
  logic [            1:0] field_word;
  logic                   request;
  logic                   write;
  logic [ REG_DATA_W-1:0] wdata;

  assign offset        = reg_req.addr[15:0];
  assign is_rule       = (offset[15:14] == CLS_RULE_BASE[15:14]);
  assign is_profile    = (offset[15:10] == CLS_PROFILE_BASE[15:10]);
  assign rule_index    = offset[13:6];
  assign rule_slot     = rule_index[RULE_SLOT_W-1:0];
  assign rule_word     = offset[5:2];
  assign profile_index = offset[9:6];
  assign field_index   = offset[5:4];
  assign field_word    = offset[3:2];
  assign request       = reg_req.valid && !reg_rsp.ready;
  assign write         = request && reg_req.write;
  assign wdata         = reg_req.wdata;

  logic rule_ok;
  logic profile_ok;

  assign rule_ok = is_rule && (int'(rule_index) < NR) && (int'(rule_word) <= CLS_RULE_RESULT_WORD);
  assign profile_ok = is_profile && (int'(profile_index) < NPROF) && (field_word != 2'd3);

  // --------------------------------------------------------------------------
  // Shadow set
  // --------------------------------------------------------------------------
  logic         [   NR-1:0][RULE_KEY_W-1:0] shadow_value;
  logic         [   NR-1:0][RULE_KEY_W-1:0] shadow_mask;
  logic         [   NR-1:0]                 shadow_valid;
  cls_result_t  [   NR-1:0]                 shadow_result;
  cls_profile_t [NPROF-1:0]                 shadow_profile;

  always_ff @(posedge clk) begin
    if (write && rule_ok) begin
      for (int r = 0; r < NR; r++) begin
        for (int w = 0; w < CLS_RULE_WORDS; w++) begin
          if (int'(rule_index) == r && int'(rule_word) == w) begin
            shadow_value[r][REG_DATA_W*w+:REG_DATA_W] <= wdata;
          end
          if (int'(rule_index) == r && int'(rule_word) == CLS_RULE_WORDS + w) begin
            shadow_mask[r][REG_DATA_W*w+:REG_DATA_W] <= wdata;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid   <= '0;
      shadow_result  <= '0;
      shadow_profile <= '0;
    end else if (write) begin
      if (rule_ok && int'(rule_word) == CLS_RULE_RESULT_WORD) begin
        shadow_valid[rule_slot]          <= wdata[CLS_RULE_VALID_BIT];
        shadow_result[rule_slot].role    <= gsb_role_e'(wdata[1:0]);
        shadow_result[rule_slot].group   <= wdata[4+:GROUP_W];
        shadow_result[rule_slot].profile <= wdata[8+:PROFILE_W];
      end
      if (profile_ok) begin
        unique case (field_word)
          2'd0: begin
            shadow_profile[profile_index][field_index].offset <= wdata[FIELD_OFFSET_W-1:0];
            shadow_profile[profile_index][field_index].size   <= wdata[8+:FIELD_SIZE_W];
          end
          2'd1: shadow_profile[profile_index][field_index].mask[REG_DATA_W-1:0] <= wdata;
          default: shadow_profile[profile_index][field_index].mask[KEY_W-1:REG_DATA_W] <= wdata;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Active set, copied at the barrier
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (copy) begin
      rule_value <= shadow_value;
      rule_mask  <= shadow_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_valid  <= '0;
      rule_result <= '0;
      profile     <= '0;
    end else if (copy) begin
      rule_valid  <= shadow_valid;
      rule_result <= shadow_result;
      profile     <= shadow_profile;
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  logic [CLS_NUM_COUNTERS-1:0][COUNTER_W-1:0] counter;
  logic [CLS_NUM_COUNTERS-1:0]                event_q;
  logic                                       clear;

  assign clear = write && (offset == CLS_REG_CONTROL) && wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
      counter <= '0;
    end else begin
      event_q <= count_event;
      for (int c = 0; c < CLS_NUM_COUNTERS; c++) begin
        if (clear) begin
          counter[c] <= '0;
        end else if (event_q[c] && (counter[c] != '1)) begin
          counter[c] <= counter[c] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data and response
  // --------------------------------------------------------------------------
  logic       [REG_DATA_W-1:0] rdata;
  logic                        error;
  cls_field_t                  read_field;
  logic       [           2:0] counter_index;

  assign read_field    = shadow_profile[profile_index][field_index];
  assign counter_index = 3'(offset[5:2] - CLS_REG_COUNT_BASE[5:2]);

  always_comb begin
    rdata = '0;
    error = 1'b0;
    if (is_rule) begin
      error = !rule_ok;
    end else if (is_profile) begin
      error = !profile_ok;
      unique case (field_word)
        2'd0: begin
          rdata[FIELD_OFFSET_W-1:0] = read_field.offset;
          rdata[8+:FIELD_SIZE_W]    = read_field.size;
        end
        2'd1:    rdata = read_field.mask[REG_DATA_W-1:0];
        default: rdata = read_field.mask[KEY_W-1:REG_DATA_W];
      endcase
    end else if (offset == CLS_REG_CONTROL) begin
      rdata = '0;
    end else if (offset == CLS_REG_STATUS) begin
      error = reg_req.write;
      rdata = {active_gen, barrier_gen, arrived, 8'd0};
      rdata[0] = barrier_pending;
      rdata[CLS_STATUS_COUNT_LSB+:CLS_BARRIER_CNT_W] = barrier_count;
    end else if (offset == CLS_REG_SIZES) begin
      error = reg_req.write;
      rdata = {4'd0, 4'(CFG.num_ports), 8'(NPROF), 16'(NR)};
    end else if (offset >= CLS_REG_COUNT_BASE &&
                 offset < CLS_REG_COUNT_BASE + 16'(4 * CLS_NUM_COUNTERS)) begin
      error = reg_req.write;
      rdata = counter[counter_index];
    end else begin
      error = 1'b1;
    end
    if (error || reg_req.write) begin
      rdata = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.ready <= request;
      reg_rsp.error <= request && error;
      reg_rsp.rdata <= request ? rdata : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |=> !reg_rsp.ready);

  a_ready_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> $past(reg_req.valid));
`endif

endmodule
