// ============================================================================
// gsb_probe_gen_regs.sv : probe generator registers, slots and counters
// ============================================================================

module gsb_probe_gen_regs
  import gsb_pkg::*;
  import gsb_probe_gen_pkg::*;
#(
    parameter type         reg_req_t = gsb_reg_req_t,
    parameter type         reg_rsp_t = gsb_reg_rsp_t,
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t             reg_req,
    output reg_rsp_t             reg_rsp,
    input  logic                 commit_valid,
    input  logic     [GEN_W-1:0] commit_gen,

    output gsb_probe_lane_cfg_t        slot_cfg [NUM_SLOTS][NUM_LANES],
    output logic                [15:0] ethertype,

    input logic [NUM_LANES-1:0] lane_busy,
    input logic [NUM_LANES-1:0] frame_done,
    input logic [NUM_LANES-1:0] frame_abandoned,
    input logic [    SEQ_W-1:0] next_sequence  [NUM_LANES]
);

  localparam int unsigned LANE_SEL_W = 3;
  localparam int unsigned HALF_W = 32;
  localparam logic [HALF_W-1:0] LOW_BEFORE_WRAP = 32'hFFFF_FFFE;
  localparam logic [REG_DATA_W-1:0] LENGTH_MIN = REG_DATA_W'(MIN_FRAME);
  localparam logic [REG_DATA_W-1:0] LENGTH_MAX = REG_DATA_W'(MAX_FRAME);

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_CONTROL,
    TARGET_STATUS,
    TARGET_ETHERTYPE,
    TARGET_COUNTER,
    TARGET_SHADOW,
    TARGET_ACTIVE
  } target_e;

  typedef struct packed {
    target_e               target;
    logic [LANE_SEL_W-1:0] lane;
    logic [SLOT_W-1:0]     slot;
    gsb_pgen_field_e       field;
    gsb_pgen_counter_e     counter;
    logic                  write;
    logic [REG_DATA_W-1:0] wdata;
  } decoded_t;

  // --------------------------------------------------------------------------
  // Field packing
  // --------------------------------------------------------------------------
  function automatic logic [REG_DATA_W-1:0] field_word(gsb_probe_lane_cfg_t cfg,
                                                       gsb_pgen_field_e field);
    logic [REG_DATA_W-1:0] word;
    word = '0;
    unique case (field)
      FIELD_LANE_CONTROL: begin
        word[LANE_ENABLE_BIT]           = cfg.enable;
        word[LANE_PRBS_LSB+:2]          = cfg.prbs;
        word[LANE_STREAM_LSB+:STREAM_W] = cfg.stream;
      end
      FIELD_INTERVAL:   word = cfg.interval;
      FIELD_LENGTH:     word = REG_DATA_W'(cfg.length);
      FIELD_DST_MAC_LO: word = cfg.dst_mac[31:0];
      FIELD_DST_MAC_HI: word = REG_DATA_W'(cfg.dst_mac[47:32]);
      FIELD_SRC_MAC_LO: word = cfg.src_mac[31:0];
      FIELD_SRC_MAC_HI: word = REG_DATA_W'(cfg.src_mac[47:32]);
      default:          word = '0;
    endcase
    return word;
  endfunction

  function automatic gsb_probe_lane_cfg_t field_update(
      gsb_probe_lane_cfg_t cfg, gsb_pgen_field_e field, logic [REG_DATA_W-1:0] word);
    gsb_probe_lane_cfg_t updated;
    updated = cfg;
    unique case (field)
      FIELD_LANE_CONTROL: begin
        updated.enable = word[LANE_ENABLE_BIT];
        updated.prbs   = gsb_prbs_e'(word[LANE_PRBS_LSB+:2]);
        updated.stream = word[LANE_STREAM_LSB+:STREAM_W];
      end
      FIELD_INTERVAL:   updated.interval = word;
      FIELD_LENGTH: begin
        if (word < LENGTH_MIN) begin
          updated.length = LEN_W'(MIN_FRAME);
        end else if (word > LENGTH_MAX) begin
          updated.length = LEN_W'(MAX_FRAME);
        end else begin
          updated.length = word[LEN_W-1:0];
        end
      end
      FIELD_DST_MAC_LO: updated.dst_mac[31:0] = word;
      FIELD_DST_MAC_HI: updated.dst_mac[47:32] = word[15:0];
      FIELD_SRC_MAC_LO: updated.src_mac[31:0] = word;
      FIELD_SRC_MAC_HI: updated.src_mac[47:32] = word[15:0];
      default: begin
      end
    endcase
    return updated;
  endfunction

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  // The request is held until the cycle after the response. It is decoded in
  // its first cycle and answered from the registered decode in the next.
  reg_rsp_t                     rsp_q;
  logic                         pending_q;
  decoded_t                     decoded_q;
  decoded_t                     decoded;
  logic                         access;
  logic     [PGEN_OFFSET_W-1:0] offset;
  logic     [   LANE_SEL_W-1:0] lane_sel;
  logic                         lane_ok;
  logic                         field_ok;

  assign access   = reg_req.valid && !pending_q && !rsp_q.ready;
  assign offset   = reg_req.addr[PGEN_OFFSET_W-1:0];
  assign lane_sel = offset[PGEN_LANE_LSB+:LANE_SEL_W];
  assign lane_ok  = 32'(lane_sel) < NUM_LANES;
  assign field_ok = offset[2+:PGEN_FIELD_SEL_W] <= FIELD_SRC_MAC_HI;

  always_comb begin
    decoded         = '0;
    decoded.target  = TARGET_NONE;
    decoded.lane    = lane_sel;
    decoded.slot    = offset[PGEN_SLOT_LSB+:SLOT_W];
    decoded.field   = gsb_pgen_field_e'(offset[2+:PGEN_FIELD_SEL_W]);
    decoded.counter = gsb_pgen_counter_e'(offset[2+:PGEN_COUNTER_SEL_W]);
    decoded.write   = reg_req.write;
    decoded.wdata   = reg_req.wdata;
    if (offset[SHADOW_BIT]) begin
      if (offset[SHADOW_BIT-1:PGEN_SLOT_LSB] == '0 && lane_ok && field_ok) begin
        decoded.target = TARGET_SHADOW;
      end
    end else if (offset[PGEN_OFFSET_W-1:PGEN_SLOT_LSB+SLOT_W] ==
                 PGEN_ACTIVE_BASE[PGEN_OFFSET_W-1:PGEN_SLOT_LSB+SLOT_W]) begin
      if (lane_ok && field_ok) begin
        decoded.target = TARGET_ACTIVE;
      end
    end else if (offset[PGEN_OFFSET_W-1:PGEN_COUNTER_LANE_LSB+LANE_SEL_W] ==
                 PGEN_COUNTER_BASE[PGEN_OFFSET_W-1:PGEN_COUNTER_LANE_LSB+LANE_SEL_W]) begin
      decoded.lane = offset[PGEN_COUNTER_LANE_LSB+:LANE_SEL_W];
      if (32'(decoded.lane) < NUM_LANES) begin
        decoded.target = TARGET_COUNTER;
      end
    end else begin
      unique case (offset)
        PGEN_CONTROL:   decoded.target = TARGET_CONTROL;
        PGEN_STATUS:    decoded.target = TARGET_STATUS;
        PGEN_ETHERTYPE: decoded.target = TARGET_ETHERTYPE;
        default:        decoded.target = TARGET_NONE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      decoded_q <= '0;
    end else begin
      pending_q <= access;
      if (access) begin
        decoded_q <= decoded;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  gsb_probe_lane_cfg_t                  shadow_q         [NUM_LANES];
  gsb_probe_lane_cfg_t                  slot_q           [NUM_SLOTS] [NUM_LANES];
  logic                [          15:0] ethertype_q;
  logic                [    HALF_W-1:0] frames_lo_q      [NUM_LANES];
  logic                [    HALF_W-1:0] frames_hi_q      [NUM_LANES];
  logic                [ NUM_LANES-1:0] frames_lo_full_q;
  logic                [    HALF_W-1:0] frames_hi_held_q [NUM_LANES];
  logic                [REG_DATA_W-1:0] abandoned_q      [NUM_LANES];

  // --------------------------------------------------------------------------
  // Read data and errors
  // --------------------------------------------------------------------------
  logic                                 error;
  logic                [REG_DATA_W-1:0] rdata;
  logic                                 do_write;
  logic                                 clear;
  logic                                 latch_high;

  always_comb begin
    error = 1'b0;
    rdata = '0;
    unique case (decoded_q.target)
      TARGET_CONTROL:   rdata = '0;
      TARGET_STATUS: begin
        rdata = REG_DATA_W'(lane_busy);
        error = decoded_q.write;
      end
      TARGET_ETHERTYPE: rdata = REG_DATA_W'(ethertype_q);
      TARGET_COUNTER: begin
        unique case (decoded_q.counter)
          COUNTER_FRAMES_LO: rdata = frames_lo_q[decoded_q.lane];
          COUNTER_FRAMES_HI: rdata = frames_hi_held_q[decoded_q.lane];
          COUNTER_ABANDONED: rdata = abandoned_q[decoded_q.lane];
          default:           rdata = next_sequence[decoded_q.lane];
        endcase
        error = decoded_q.write;
      end
      TARGET_SHADOW:    rdata = field_word(shadow_q[decoded_q.lane], decoded_q.field);
      TARGET_ACTIVE: begin
        rdata = field_word(slot_q[decoded_q.slot][decoded_q.lane], decoded_q.field);
        error = decoded_q.write;
      end
      default:          error = 1'b1;
    endcase
  end

  assign do_write = pending_q && decoded_q.write && !error;
  assign clear = do_write && decoded_q.target == TARGET_CONTROL && decoded_q.wdata[0];
  assign latch_high = pending_q && !decoded_q.write && decoded_q.target == TARGET_COUNTER &&
      decoded_q.counter == COUNTER_FRAMES_LO;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= pending_q;
      rsp_q.error <= pending_q && error;
      rsp_q.rdata <= (pending_q && !decoded_q.write) ? rdata : '0;
    end
  end

  assign reg_rsp = rsp_q;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ethertype_q <= ETH_PROBE_DFLT;
    end else if (do_write && decoded_q.target == TARGET_ETHERTYPE) begin
      ethertype_q <= decoded_q.wdata[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_LANES; i++) begin
        shadow_q[i] <= PROBE_LANE_CFG_RESET;
      end
    end else if (do_write && decoded_q.target == TARGET_SHADOW) begin
      shadow_q[decoded_q.lane] <=
          field_update(shadow_q[decoded_q.lane], decoded_q.field, decoded_q.wdata);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_SLOTS; n++) begin
        for (int i = 0; i < NUM_LANES; i++) begin
          slot_q[n][i] <= PROBE_LANE_CFG_RESET;
        end
      end
    end else if (commit_valid) begin
      slot_q[gen_slot(commit_gen)] <= shadow_q;
    end
  end

  assign slot_cfg  = slot_q;
  assign ethertype = ethertype_q;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // The high half steps in the same cycle as the low half wraps, from a flag
  // kept with the low half, so no carry chain spans 64 bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_LANES; i++) begin
        frames_lo_q[i]      <= '0;
        frames_hi_q[i]      <= '0;
        frames_hi_held_q[i] <= '0;
        abandoned_q[i]      <= '0;
      end
      frames_lo_full_q <= '0;
    end else begin
      for (int i = 0; i < NUM_LANES; i++) begin
        if (clear) begin
          frames_lo_q[i]      <= '0;
          frames_hi_q[i]      <= '0;
          frames_lo_full_q[i] <= 1'b0;
        end else if (frame_done[i]) begin
          frames_lo_q[i]      <= frames_lo_q[i] + 1'b1;
          frames_lo_full_q[i] <= frames_lo_q[i] == LOW_BEFORE_WRAP;
          if (frames_lo_full_q[i]) begin
            frames_hi_q[i] <= frames_hi_q[i] + 1'b1;
          end
        end

        if (clear) begin
          abandoned_q[i] <= '0;
        end else if (frame_abandoned[i] && abandoned_q[i] != '1) begin
          abandoned_q[i] <= abandoned_q[i] + 1'b1;
        end

        if (latch_high && decoded_q.lane == LANE_SEL_W'(i)) begin
          frames_hi_held_q[i] <= frames_hi_q[i];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_response_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_q.ready |=> !rsp_q.ready);

  a_response_only_to_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_q.ready |-> $past(reg_req.valid));

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_q |-> reg_req.valid && reg_req.addr == $past(
      reg_req.addr
  ));

`endif

  for (genvar i = 0; i < NUM_LANES; i++) begin : g_counter_checks
`ifndef SYNTHESIS
    a_low_full_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        frames_lo_full_q[i] == (frames_lo_q[i] == '1));
`endif
  end

endmodule
