// ============================================================================
// gsb_corr_regs.sv : correlator registers, group settings and counters
// ============================================================================

module gsb_corr_regs
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter  gsb_cfg_t    CFG       = GSB_CFG_FULL,
    parameter  type         reg_req_t = gsb_reg_req_t,
    parameter  type         reg_rsp_t = gsb_reg_rsp_t,
    localparam int unsigned NB        = CFG.table_banks,
    localparam int unsigned NG        = CFG.num_groups,
    localparam int unsigned SCW       = $clog2(CFG.stash_depth + 1)
) (
    input  logic        clk,
    input  logic        rst_n,
    input  reg_req_t    reg_req,
    output reg_rsp_t    reg_rsp,
    input  gsb_commit_t commit,

    input corr_events_t           bank_events [NB],
    input logic         [SCW-1:0] stash_count [NB],
    input logic                   sample_sent,
    input logic                   status_idle,
    input logic                   status_ready,

    output logic                           policy_first   [NUM_SLOTS][NG],
    output logic         [AGE_LIMIT_W-1:0] age_limit      [NUM_SLOTS][NG],
    output logic         [      GEN_W-1:0] first_valid_gen[NUM_SLOTS][NG],
    output gsb_irq_src_t                   irq_src
);

  localparam logic [15:0] REG_CONTROL = 16'h0000;
  localparam logic [15:0] REG_STATUS = 16'h0004;
  localparam logic [15:0] REG_COUNTERS = 16'h0010;  // eight 32-bit counters
  localparam logic [15:0] REG_SAMPLES_LO = 16'h0030;
  localparam logic [15:0] REG_SAMPLES_HI = 16'h0034;
  localparam logic [15:0] REG_CYCLES_LO = 16'h0038;
  localparam logic [15:0] REG_CYCLES_HI = 16'h003C;
  localparam logic [15:0] REG_STASH_PEAK = 16'h0040;
  localparam logic [15:0] REG_BANK_OPS = 16'h0060;
  localparam logic [15:0] REG_GROUP_ACTIVE = 16'h1000;
  localparam logic [15:0] REG_GROUP = 16'h8000;
  localparam int unsigned NUM_COUNTERS = 8;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned WIDE_SAMPLES = 0;
  localparam int unsigned WIDE_CYCLES = 1;
  localparam int unsigned WIDE_BANK = 2;
  localparam int unsigned NUM_WIDE = WIDE_BANK + NB;
  localparam int unsigned WIDE_SEL_W = $clog2(NUM_WIDE);
  localparam int unsigned AGE_LSB = 0;
  localparam int unsigned POLICY_BIT = 16;
  localparam int unsigned RESTART_BIT = 17;
  localparam int unsigned FVG_LSB = 24;
  localparam int unsigned SLOT_STRIDE_LSB = 6;  // 0x40 per slot

  typedef enum int unsigned {
    CNT_UNMATCHED  = 0,
    CNT_EXPIRED    = 1,
    CNT_TABLE_FULL = 2,
    CNT_DUPLICATES = 3,
    CNT_REPEATS    = 4,
    CNT_RETRACTS   = 5,
    CNT_STALE      = 6,
    CNT_WAITS      = 7
  } counter_e;

  typedef enum logic [1:0] {
    REG_IDLE,
    REG_RESPOND,
    REG_GAP
  } reg_state_e;

  // --------------------------------------------------------------------------
  // Group settings
  // --------------------------------------------------------------------------

  logic                   shadow_policy_q [NG];
  logic [AGE_LIMIT_W-1:0] shadow_age_q    [NG];
  logic                   shadow_restart_q[NG];
  logic [      GEN_W-1:0] fvg_q           [NG];
  logic                   shadow_write;
  logic [    GROUP_W-1:0] shadow_group;
  logic                   clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < NG; g++) begin
        shadow_policy_q[g]  <= 1'b0;
        shadow_age_q[g]     <= '0;
        shadow_restart_q[g] <= 1'b0;
        fvg_q[g]            <= '0;
        for (int n = 0; n < NUM_SLOTS; n++) begin
          policy_first[n][g]    <= 1'b1;
          age_limit[n][g]       <= '0;
          first_valid_gen[n][g] <= '0;
        end
      end
    end else begin
      for (int g = 0; g < NG; g++) begin
        if (commit.valid) begin
          logic [GEN_W-1:0] next_fvg;
          logic [GEN_W-1:0] lag;
          // Keep the first-valid generation within 127 of the newest one,
          // so that the serial compare stays meaningful.
          lag      = commit.gen - fvg_q[g];
          next_fvg = lag[GEN_W-1] ? commit.gen - GEN_W'(127) : fvg_q[g];
          if (shadow_restart_q[g]) next_fvg = commit.gen;
          fvg_q[g]                                 <= next_fvg;
          policy_first[gen_slot(commit.gen)][g]    <= !shadow_policy_q[g];
          age_limit[gen_slot(commit.gen)][g]       <= shadow_age_q[g];
          first_valid_gen[gen_slot(commit.gen)][g] <= next_fvg;
          shadow_restart_q[g]                      <= 1'b0;
        end else if (shadow_write && (shadow_group == GROUP_W'(g))) begin
          shadow_age_q[g]     <= reg_req.wdata[AGE_LSB+:AGE_LIMIT_W];
          shadow_policy_q[g]  <= reg_req.wdata[POLICY_BIT];
          shadow_restart_q[g] <= reg_req.wdata[RESTART_BIT];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  logic [   CNT_W-1:0] counter_q    [NUM_COUNTERS];
  logic [ EVENT_W+2:0] increment    [NUM_COUNTERS];
  logic [ EVENT_W+2:0] increment_q  [NUM_COUNTERS];
  logic [   CNT_W-1:0] wide_lo_q    [    NUM_WIDE];
  logic [   CNT_W-1:0] wide_hi_q    [    NUM_WIDE];
  logic [NUM_WIDE-1:0] wide_carry_q;
  logic [NUM_WIDE-1:0] wide_step;
  logic [     SCW-1:0] peak_q       [          NB];
  logic [   CNT_W-1:0] hi_latch_q   [    NUM_WIDE];

  always_comb begin
    for (int c = 0; c < NUM_COUNTERS; c++) increment[c] = '0;
    for (int b = 0; b < NB; b++) begin
      increment[CNT_UNMATCHED] += bank_events[b].unmatched;
      increment[CNT_EXPIRED] += (EVENT_W + 3)'(bank_events[b].expired);
      increment[CNT_TABLE_FULL] += bank_events[b].table_full;
      increment[CNT_DUPLICATES] += bank_events[b].duplicate;
      increment[CNT_REPEATS] += bank_events[b].repeated;
      increment[CNT_RETRACTS] += bank_events[b].retract;
      increment[CNT_STALE] += (EVENT_W + 3)'(bank_events[b].stale);
      increment[CNT_WAITS] += bank_events[b].waited;
    end
  end

  // Event sums are registered before the wide add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_COUNTERS; c++) increment_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) increment_q[c] <= increment[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_COUNTERS; c++) counter_q[c] <= '0;
      for (int b = 0; b < NB; b++) begin
        peak_q[b] <= '0;
      end
      for (int w = 0; w < NUM_WIDE; w++) begin
        wide_lo_q[w] <= '0;
        wide_hi_q[w] <= '0;
      end
      wide_carry_q <= '0;
    end else if (clear) begin
      for (int c = 0; c < NUM_COUNTERS; c++) counter_q[c] <= '0;
      for (int b = 0; b < NB; b++) begin
        peak_q[b] <= '0;
      end
      for (int w = 0; w < NUM_WIDE; w++) begin
        wide_lo_q[w] <= '0;
        wide_hi_q[w] <= '0;
      end
      wide_carry_q <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        logic [CNT_W+EVENT_W+2:0] sum;
        sum = (CNT_W + EVENT_W + 3)'(increment_q[c]) + (CNT_W + EVENT_W + 3)'(counter_q[c]);
        counter_q[c] <= (sum > (CNT_W + EVENT_W + 3)'({CNT_W{1'b1}})) ? '1 : sum[CNT_W-1:0];
      end
      for (int b = 0; b < NB; b++) begin
        if (stash_count[b] > peak_q[b]) peak_q[b] <= stash_count[b];
      end
      // 64-bit counters as two halves, the upper one a cycle late on a
      // registered carry; a read adds the pending carry back in
      for (int w = 0; w < NUM_WIDE; w++) begin
        wide_lo_q[w]    <= wide_lo_q[w] + CNT_W'(wide_step[w]);
        wide_carry_q[w] <= wide_step[w] && (wide_lo_q[w] == '1);
        wide_hi_q[w]    <= wide_hi_q[w] + CNT_W'(wide_carry_q[w]);
      end
    end
  end

  always_comb begin
    wide_step[WIDE_SAMPLES] = sample_sent;
    wide_step[WIDE_CYCLES]  = 1'b1;
    for (int b = 0; b < NB; b++) wide_step[WIDE_BANK+b] = bank_events[b].operation;
  end

  logic [CNT_W-1:0] wide_hi[NUM_WIDE];

  always_comb begin
    for (int w = 0; w < NUM_WIDE; w++) wide_hi[w] = wide_hi_q[w] + CNT_W'(wide_carry_q[w]);
  end

  logic unused_commit;
  assign unused_commit = commit.map_swap;

  assign irq_src = '{
          table_full: increment_q[CNT_TABLE_FULL] != '0,
          error: increment_q[CNT_STALE] != '0,
          default: 1'b0
      };

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------

  reg_state_e                  state_q;
  logic                        accept;
  logic       [          15:0] offset;
  logic       [     CNT_W-1:0] read_data;
  logic                        read_error;
  logic                        latch_hi;
  logic       [WIDE_SEL_W-1:0] wide_sel;
  logic       [REG_DATA_W-1:0] rdata_q;
  logic                        error_q;

  assign accept = reg_req.valid && (state_q == REG_IDLE);
  assign offset = reg_req.addr[15:0];

  always_comb begin
    read_data    = '0;
    read_error   = 1'b0;
    latch_hi     = 1'b0;
    wide_sel     = WIDE_SEL_W'(WIDE_SAMPLES);
    shadow_write = 1'b0;
    shadow_group = offset[2+:GROUP_W];
    clear        = 1'b0;

    if (offset == REG_CONTROL) begin
      clear = accept && reg_req.write && reg_req.wdata[0];
    end else if (offset == REG_STATUS) begin
      read_data  = {30'd0, status_ready, status_idle};
      read_error = reg_req.write;
    end else if ((offset >= REG_COUNTERS) && (offset < REG_COUNTERS + 16'(4 * NUM_COUNTERS))) begin
      read_data  = counter_q[offset[4:2]-3'(REG_COUNTERS[4:2])];
      read_error = reg_req.write;
    end else if (offset == REG_SAMPLES_LO) begin
      read_data  = wide_lo_q[WIDE_SAMPLES];
      latch_hi   = 1'b1;
      read_error = reg_req.write;
    end else if (offset == REG_CYCLES_LO) begin
      read_data  = wide_lo_q[WIDE_CYCLES];
      latch_hi   = 1'b1;
      wide_sel   = WIDE_SEL_W'(WIDE_CYCLES);
      read_error = reg_req.write;
    end else if (offset == REG_SAMPLES_HI) begin
      read_data  = hi_latch_q[WIDE_SAMPLES];
      read_error = reg_req.write;
    end else if (offset == REG_CYCLES_HI) begin
      read_data  = hi_latch_q[WIDE_CYCLES];
      read_error = reg_req.write;
    end else if ((offset >= REG_STASH_PEAK) && (offset < REG_STASH_PEAK + 16'(4 * NB))) begin
      read_data  = CNT_W'(peak_q[offset[3:2]]);
      read_error = reg_req.write;
    end else if ((offset >= REG_BANK_OPS) && (offset < REG_BANK_OPS + 16'(8 * NB))) begin
      read_error = reg_req.write;
      wide_sel   = WIDE_SEL_W'(WIDE_BANK) + WIDE_SEL_W'(offset[4:3]);
      if (!offset[2]) begin
        read_data = wide_lo_q[wide_sel];
        latch_hi  = 1'b1;
      end else begin
        read_data = hi_latch_q[wide_sel];
      end
    end else if ((offset >= REG_GROUP_ACTIVE) &&
                 (offset < REG_GROUP_ACTIVE + 16'(NUM_SLOTS << SLOT_STRIDE_LSB)) &&
                 (32'(offset[2+:GROUP_W]) < NG)) begin
      read_data = '0;
      read_data[AGE_LSB+:AGE_LIMIT_W] = age_limit[offset[SLOT_STRIDE_LSB+:SLOT_W]][offset[2+:GROUP_W]];
      read_data[POLICY_BIT] = !policy_first[offset[SLOT_STRIDE_LSB+:SLOT_W]][offset[2+:GROUP_W]];
      read_data[FVG_LSB+:GEN_W]       = first_valid_gen[offset[SLOT_STRIDE_LSB+:SLOT_W]][offset[2+:GROUP_W]];
      read_error = reg_req.write;
    end else if ((offset >= REG_GROUP) && (offset < REG_GROUP + 16'(4 * NG))) begin
      read_data[AGE_LSB+:AGE_LIMIT_W] = shadow_age_q[shadow_group];
      read_data[POLICY_BIT]           = shadow_policy_q[shadow_group];
      read_data[RESTART_BIT]          = shadow_restart_q[shadow_group];
      shadow_write                    = accept && reg_req.write;
    end else begin
      read_error = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REG_IDLE;
      rdata_q <= '0;
      error_q <= 1'b0;
      for (int w = 0; w < NUM_WIDE; w++) hi_latch_q[w] <= '0;
    end else begin
      unique case (state_q)
        REG_IDLE:    if (accept) state_q <= REG_RESPOND;
        REG_RESPOND: state_q <= REG_GAP;
        REG_GAP:     state_q <= REG_IDLE;
        default:     state_q <= REG_IDLE;
      endcase
      if (accept) begin
        rdata_q <= reg_req.write ? '0 : read_data;
        error_q <= read_error;
        if (latch_hi && !reg_req.write) hi_latch_q[wide_sel] <= wide_hi[wide_sel];
      end
    end
  end

  always_comb begin
    reg_rsp       = '0;
    reg_rsp.ready = state_q == REG_RESPOND;
    reg_rsp.error = error_q;
    reg_rsp.rdata = rdata_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> reg_rsp.ready);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_req.valid && (state_q == REG_RESPOND) |-> $stable(
      reg_req.addr
  ));
`endif

endmodule
