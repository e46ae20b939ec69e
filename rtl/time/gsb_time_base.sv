// ============================================================================
// gsb_time_base.sv : core time base, steps, rate changes and PPS
// ============================================================================

module gsb_time_base
  import gsb_pkg::*;
#(
    parameter  gsb_cfg_t                    CFG           = GSB_CFG_FULL,
    parameter  type                         reg_req_t     = gsb_reg_req_t,
    parameter  type                         reg_rsp_t     = gsb_reg_rsp_t,
    parameter  logic        [TIME_NS_W-1:0] PPS_PERIOD_NS = 64'd1_000_000_000,
    localparam int unsigned                 NP            = CFG.num_ports
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    // Commit
    /* verilator lint_off UNUSEDSIGNAL */  // commit.map_swap concerns the router only
    input gsb_commit_t commit,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [GEN_W-1:0] generation,
    input logic             barrier_pending,

    // Ports
    input  logic        [NP-1:0] port_in_reset,
    output logic                 tc_valid     [NP],
    output gsb_tc_msg_t          tc_msg       [NP],
    input  logic                 tc_ready     [NP],
    output logic        [NP-1:0] port_unsynced,

    // Time
    output gsb_ts_t      now,
    output gsb_time_t    wall_offset[2**EPOCH_W],
    input  logic         pps_in,
    output logic         pps_out,
    output gsb_irq_src_t irq_src
);

  localparam int unsigned INCR_W = INCR_FRAC_W + 2;
  localparam int unsigned NUM_EPOCHS = 2 ** EPOCH_W;
  localparam int unsigned ADD_LAT = 3;
  localparam int unsigned SAMPLE_W = $clog2(SAMPLE_PERIOD);
  localparam int unsigned LEAD_SHIFT = INCR_FRAC_W - TIME_FRAC_W - $clog2(COMMIT_LEAD);

  localparam logic [INCR_W-1:0] INCR_NOMINAL = 42'h215_5555_5555;
  localparam logic [31:0] PPS_WIDTH_RESET = 32'd48_000_000;

  typedef logic [INCR_W-1:0] incr_t;

  // --------------------------------------------------------------------------
  // Register offsets
  // --------------------------------------------------------------------------
  localparam logic [15:0] REG_CTRL = 16'h000;
  localparam logic [15:0] REG_STATUS = 16'h004;
  localparam logic [15:0] REG_EVENT = 16'h008;
  localparam logic [15:0] REG_U_NS_LO = 16'h010;
  localparam logic [15:0] REG_U_NS_HI = 16'h014;
  localparam logic [15:0] REG_U_FRAC = 16'h018;
  localparam logic [15:0] REG_W_NS_LO = 16'h020;
  localparam logic [15:0] REG_W_NS_HI = 16'h024;
  localparam logic [15:0] REG_W_FRAC = 16'h028;
  localparam logic [15:0] REG_SNAP_EPOCH = 16'h02C;
  localparam logic [15:0] REG_INCR_LO = 16'h030;
  localparam logic [15:0] REG_INCR_HI = 16'h034;
  localparam logic [15:0] REG_RATE_INCR_LO = 16'h040;
  localparam logic [15:0] REG_RATE_INCR_HI = 16'h044;
  localparam logic [15:0] REG_RATE_TIME_LO = 16'h048;
  localparam logic [15:0] REG_RATE_TIME_HI = 16'h04C;
  localparam logic [15:0] REG_RATE_ARM = 16'h050;
  localparam logic [15:0] REG_STEP_DELTA_FRAC = 16'h060;
  localparam logic [15:0] REG_STEP_DELTA_LO = 16'h064;
  localparam logic [15:0] REG_STEP_DELTA_HI = 16'h068;
  localparam logic [15:0] REG_STEP_TIME_LO = 16'h06C;
  localparam logic [15:0] REG_STEP_TIME_HI = 16'h070;
  localparam logic [15:0] REG_STEP_ARM = 16'h074;
  localparam logic [15:0] REG_OFFSET_BASE = 16'h080;
  localparam logic [15:0] REG_PPS_WIDTH = 16'h0C0;
  localparam logic [15:0] REG_CAP_U_NS_LO = 16'h0D0;
  localparam logic [15:0] REG_CAP_U_NS_HI = 16'h0D4;
  localparam logic [15:0] REG_CAP_U_FRAC = 16'h0D8;
  localparam logic [15:0] REG_CAP_EPOCH = 16'h0DC;
  localparam logic [15:0] REG_CAP_W_NS_LO = 16'h0E0;
  localparam logic [15:0] REG_CAP_W_NS_HI = 16'h0E4;
  localparam logic [15:0] REG_CAP_W_FRAC = 16'h0E8;
  localparam logic [15:0] REG_CAP_COUNT = 16'h0EC;

  localparam int unsigned CTRL_PPS_OUT_EN = 0;
  localparam int unsigned CTRL_PPS_IN_EN = 1;
  localparam int unsigned CTRL_CLEAR = 8;

  localparam int unsigned EVENT_PPS_CAPTURED = 0;
  localparam int unsigned EVENT_RATE_APPLIED = 1;
  localparam int unsigned EVENT_STEP_APPLIED = 2;
  localparam int unsigned EVENT_PPS_OUT = 3;
  localparam int unsigned EVENT_W = 4;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  logic                      pps_out_en_q;
  logic                      pps_in_en_q;
  logic      [  EVENT_W-1:0] event_q;
  incr_t                     rate_incr_reg_q;
  logic      [TIME_NS_W-1:0] rate_time_reg_q;
  gsb_time_t                 step_delta_reg_q;
  logic      [TIME_NS_W-1:0] step_time_reg_q;
  logic      [         31:0] pps_width_q;
  logic      [         31:0] cap_count_q;
  logic                      arm_busy;
  logic                      arm_done;
  logic                      arm_is_step_q;
  logic      [          2:0] arm_count_q;

  // --------------------------------------------------------------------------
  // Counter, rate changes and steps
  // --------------------------------------------------------------------------
  gsb_ts_t                   now_q;
  incr_t                     incr_q;
  logic      [  EPOCH_W-1:0] epoch_q;
  gsb_time_t                 offsets_q         [NUM_EPOCHS];
  logic                      step_armed_q;
  logic                      step_announce;
  logic      [  EPOCH_W-1:0] step_epoch_q;
  gsb_time_t                 step_time_q;
  logic                      step_hit;
  logic                      rate_armed_q;
  logic                      rate_announce;
  incr_t                     rate_incr_armed_q;
  gsb_time_t                 rate_time_q;
  logic                      rate_hit;
  logic                      step_guard_busy;
  logic                      step_near;
  logic                      rate_guard_busy;
  logic                      rate_near;

  gsb_time_base_adjust #(
      .INCR_NOMINAL(INCR_NOMINAL),
      .ADD_LAT     (ADD_LAT)
  ) u_adjust (
      .clk            (clk),
      .rst_n          (rst_n),
      .arm_busy       (arm_busy),
      .arm_done       (arm_done),
      .arm_is_step    (arm_is_step_q),
      .rate_incr_reg  (rate_incr_reg_q),
      .rate_time_reg  (rate_time_reg_q),
      .step_delta_reg (step_delta_reg_q),
      .step_time_reg  (step_time_reg_q),
      .now            (now_q),
      .incr           (incr_q),
      .epoch          (epoch_q),
      .offsets        (offsets_q),
      .step_armed     (step_armed_q),
      .step_announce  (step_announce),
      .step_epoch     (step_epoch_q),
      .step_time      (step_time_q),
      .step_hit       (step_hit),
      .rate_armed     (rate_armed_q),
      .rate_announce  (rate_announce),
      .rate_incr      (rate_incr_armed_q),
      .rate_time      (rate_time_q),
      .rate_hit       (rate_hit),
      .step_guard_busy(step_guard_busy),
      .step_near      (step_near),
      .rate_guard_busy(rate_guard_busy),
      .rate_near      (rate_near)
  );

  assign now = now_q;
  assign wall_offset = offsets_q;
  assign arm_done = arm_busy && (arm_count_q == 3'(ADD_LAT));

  // --------------------------------------------------------------------------
  // Wall time
  // --------------------------------------------------------------------------
  gsb_time_t               wall;
  gsb_time_t               wall_u_q    [ADD_LAT];
  logic      [EPOCH_W-1:0] wall_epoch_q[ADD_LAT];

  // The wall pipeline is reset because the PPS compare and the U_NS_LO
  // snapshot use it without a valid flag.
  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT),
      .RESET   (1'b1)
  ) u_wall_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (now_q.u),
      .b       (offsets_q[now_q.epoch]),
      .carry_in(1'b0),
      .sum     (wall)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ADD_LAT; i++) begin
        wall_u_q[i]     <= '0;
        wall_epoch_q[i] <= '0;
      end
    end else begin
      wall_u_q[0]     <= now_q.u;
      wall_epoch_q[0] <= now_q.epoch;
      for (int i = 1; i < ADD_LAT; i++) begin
        wall_u_q[i]     <= wall_u_q[i-1];
        wall_epoch_q[i] <= wall_epoch_q[i-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Commit time
  // --------------------------------------------------------------------------
  gsb_time_t               commit_time;
  logic      [ADD_LAT-1:0] commit_pipe_q;
  logic      [  GEN_W-1:0] commit_gen_q  [ADD_LAT];
  logic                    commit_busy;

  gsb_time_add #(
      .WIDTH   (TIME_W),
      .SEGMENTS(ADD_LAT)
  ) u_commit_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (now_q.u),
      .b       (TIME_W'(incr_q >> LEAD_SHIFT)),
      .carry_in(1'b0),
      .sum     (commit_time)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pipe_q <= '0;
      for (int i = 0; i < ADD_LAT; i++) commit_gen_q[i] <= '0;
    end else begin
      commit_pipe_q   <= {commit_pipe_q[ADD_LAT-2:0], commit.valid};
      commit_gen_q[0] <= commit.gen;
      for (int i = 1; i < ADD_LAT; i++) commit_gen_q[i] <= commit_gen_q[i-1];
    end
  end

  assign commit_busy = commit.valid || (|commit_pipe_q);

  // --------------------------------------------------------------------------
  // PPS
  // --------------------------------------------------------------------------
  logic                    pps_searching;
  logic                    pps_started;
  logic                    capture_valid;
  gsb_time_t               capture_u;
  gsb_time_t               capture_w;
  logic      [EPOCH_W-1:0] capture_epoch;

  gsb_time_pps #(
      .PERIOD_NS(PPS_PERIOD_NS)
  ) u_pps (
      .clk          (clk),
      .rst_n        (rst_n),
      .now_u        (now_q.u),
      .now_epoch    (now_q.epoch),
      .wall_ns      (wall[TIME_W-1:TIME_FRAC_W]),
      .offsets      (offsets_q),
      .step_applied (step_hit),
      .out_enable   (pps_out_en_q),
      .in_enable    (pps_in_en_q),
      .width        (pps_width_q),
      .pps_in       (pps_in),
      .pps_out      (pps_out),
      .searching    (pps_searching),
      .pulse_started(pps_started),
      .capture_valid(capture_valid),
      .capture_u    (capture_u),
      .capture_w    (capture_w),
      .capture_epoch(capture_epoch)
  );

  // --------------------------------------------------------------------------
  // Port channels
  // --------------------------------------------------------------------------
  // The sample interval is exactly SAMPLE_PERIOD. When the port clock is in
  // an exact ratio to the core clock the crossing phase then cycles through
  // a fixed set of points, which bounds the resulting bias to 1/24 of a port
  // cycle, well below the noise that a dithered interval would add.
  logic [SAMPLE_W-1:0] sample_count_q;
  logic                sample_tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_count_q <= '0;
    end else begin
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  assign sample_tick = (sample_count_q == '0);

  for (genvar p = 0; p < NP; p++) begin : g_port
    gsb_time_port u_port (
        .clk            (clk),
        .rst_n          (rst_n),
        .now_u          (now_q.u),
        .now_epoch      (now_q.epoch),
        .incr           (incr_q),
        .generation     (generation),
        .barrier_pending(barrier_pending),
        .commit_busy    (commit_busy),
        .port_in_reset  (port_in_reset[p]),
        .sample_tick    (sample_tick),
        .commit_valid   (commit_pipe_q[ADD_LAT-1]),
        .commit_gen     (commit_gen_q[ADD_LAT-1]),
        .commit_time    (commit_time),
        .step_armed     (step_armed_q),
        .step_announce  (step_announce),
        .step_epoch     (step_epoch_q),
        .step_time      (step_time_q),
        .rate_armed     (rate_armed_q),
        .rate_announce  (rate_announce),
        .rate_incr      (rate_incr_armed_q),
        .rate_time      (rate_time_q),
        .tc_valid       (tc_valid[p]),
        .tc_msg         (tc_msg[p]),
        .tc_ready       (tc_ready[p]),
        .sync_need      (port_unsynced[p])
    );
  end

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_ARM,
    BUS_RESP
  } bus_state_e;

  bus_state_e                   bus_state_q;
  reg_rsp_t                     rsp_q;
  logic       [           31:0] snap_u_hi_q;
  logic       [TIME_FRAC_W-1:0] snap_u_frac_q;
  gsb_time_t                    snap_w_q;
  logic       [    EPOCH_W-1:0] snap_epoch_q;

  logic       [           15:0] offset;
  logic                         is_write;
  logic                         access;
  logic                         read_hit;
  logic                         write_hit;
  logic                         arm_request;
  logic                         arm_write;
  logic                         arm_wait;
  logic                         arm_refused;
  logic       [           31:0] read_data;
  logic       [    EVENT_W-1:0] event_set;
  logic                         offset_reg;
  logic       [            1:0] offset_epoch;
  logic       [            1:0] offset_word;

  assign offset = reg_req.addr[15:0];
  assign is_write = reg_req.write;
  assign arm_write    = reg_req.valid && is_write && reg_req.wdata[0]
                      && ((offset == REG_RATE_ARM) || (offset == REG_STEP_ARM));

  // An ARM write waits while the guard of its kind settles after an
  // announce, and is refused while the armed change of its kind is near.
  assign arm_wait = arm_write && ((offset == REG_STEP_ARM) ? step_guard_busy : rate_guard_busy);
  assign arm_refused = (offset == REG_STEP_ARM) ? step_near : rate_near;
  assign access = reg_req.valid && (bus_state_q == BUS_IDLE) && !arm_wait;
  assign arm_busy = (bus_state_q == BUS_ARM);
  assign offset_reg   = (offset[15:6] == REG_OFFSET_BASE[15:6]) && (offset[3:2] != 2'd3)
                      && (offset[1:0] == 2'd0);
  assign offset_epoch = offset[5:4];
  assign offset_word = offset[3:2];
  assign arm_request = access && arm_write;

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if (offset_reg) begin
      unique case (offset_word)
        2'd0:    read_data = 32'(offsets_q[offset_epoch][TIME_FRAC_W-1:0]);
        2'd1:    read_data = offsets_q[offset_epoch][TIME_FRAC_W+:32];
        default: read_data = offsets_q[offset_epoch][TIME_FRAC_W+32+:32];
      endcase
    end else begin
      unique case (offset)
        REG_CTRL: read_data = {30'd0, pps_in_en_q, pps_out_en_q};
        REG_STATUS: read_data = {27'd0, pps_searching, epoch_q, step_armed_q, rate_armed_q};
        REG_EVENT: read_data = 32'(event_q);
        REG_U_NS_LO: read_data = wall_u_q[ADD_LAT-1][TIME_FRAC_W+:32];
        REG_U_NS_HI: read_data = snap_u_hi_q;
        REG_U_FRAC: read_data = 32'(snap_u_frac_q);
        REG_W_NS_LO: read_data = snap_w_q[TIME_FRAC_W+:32];
        REG_W_NS_HI: read_data = snap_w_q[TIME_FRAC_W+32+:32];
        REG_W_FRAC: read_data = 32'(snap_w_q[TIME_FRAC_W-1:0]);
        REG_SNAP_EPOCH: read_data = 32'(snap_epoch_q);
        REG_INCR_LO: read_data = incr_q[31:0];
        REG_INCR_HI: read_data = 32'(incr_q[INCR_W-1:32]);
        REG_RATE_INCR_LO: read_data = rate_incr_reg_q[31:0];
        REG_RATE_INCR_HI: read_data = 32'(rate_incr_reg_q[INCR_W-1:32]);
        REG_RATE_TIME_LO: read_data = rate_time_reg_q[31:0];
        REG_RATE_TIME_HI: read_data = rate_time_reg_q[63:32];
        REG_RATE_ARM: read_data = '0;
        REG_STEP_DELTA_FRAC: read_data = 32'(step_delta_reg_q[TIME_FRAC_W-1:0]);
        REG_STEP_DELTA_LO: read_data = step_delta_reg_q[TIME_FRAC_W+:32];
        REG_STEP_DELTA_HI: read_data = step_delta_reg_q[TIME_FRAC_W+32+:32];
        REG_STEP_TIME_LO: read_data = step_time_reg_q[31:0];
        REG_STEP_TIME_HI: read_data = step_time_reg_q[63:32];
        REG_STEP_ARM: read_data = '0;
        REG_PPS_WIDTH: read_data = pps_width_q;
        REG_CAP_U_NS_LO: read_data = capture_u[TIME_FRAC_W+:32];
        REG_CAP_U_NS_HI: read_data = capture_u[TIME_FRAC_W+32+:32];
        REG_CAP_U_FRAC: read_data = 32'(capture_u[TIME_FRAC_W-1:0]);
        REG_CAP_EPOCH: read_data = 32'(capture_epoch);
        REG_CAP_W_NS_LO: read_data = capture_w[TIME_FRAC_W+:32];
        REG_CAP_W_NS_HI: read_data = capture_w[TIME_FRAC_W+32+:32];
        REG_CAP_W_FRAC: read_data = 32'(capture_w[TIME_FRAC_W-1:0]);
        REG_CAP_COUNT: read_data = cap_count_q;
        default: read_hit = 1'b0;
      endcase
    end
  end

  always_comb begin
    unique case (offset)
      REG_CTRL, REG_EVENT, REG_RATE_INCR_LO, REG_RATE_INCR_HI, REG_RATE_TIME_LO,
      REG_RATE_TIME_HI, REG_RATE_ARM, REG_STEP_DELTA_FRAC, REG_STEP_DELTA_LO,
      REG_STEP_DELTA_HI, REG_STEP_TIME_LO, REG_STEP_TIME_HI, REG_STEP_ARM,
      REG_PPS_WIDTH:
      write_hit = 1'b1;
      default: write_hit = 1'b0;
    endcase
  end

  always_comb begin
    event_set                     = '0;
    event_set[EVENT_PPS_CAPTURED] = capture_valid;
    event_set[EVENT_RATE_APPLIED] = rate_hit;
    event_set[EVENT_STEP_APPLIED] = step_hit;
    event_set[EVENT_PPS_OUT]      = pps_started;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_state_q      <= BUS_IDLE;
      rsp_q            <= '0;
      arm_is_step_q    <= 1'b0;
      arm_count_q      <= '0;
      snap_u_hi_q      <= '0;
      snap_u_frac_q    <= '0;
      snap_w_q         <= '0;
      snap_epoch_q     <= '0;
      pps_out_en_q     <= 1'b1;
      pps_in_en_q      <= 1'b1;
      event_q          <= '0;
      rate_incr_reg_q  <= INCR_NOMINAL;
      rate_time_reg_q  <= '0;
      step_delta_reg_q <= '0;
      step_time_reg_q  <= '0;
      pps_width_q      <= PPS_WIDTH_RESET;
      cap_count_q      <= '0;
    end else begin
      rsp_q <= '0;

      // events and capture count
      if (access && is_write && offset == REG_EVENT) begin
        event_q <= (event_q & ~reg_req.wdata[EVENT_W-1:0]) | event_set;
      end else begin
        event_q <= event_q | event_set;
      end

      // a capture in the cycle of a clear is counted after it
      if (access && is_write && offset == REG_CTRL && reg_req.wdata[CTRL_CLEAR]) begin
        cap_count_q <= 32'(capture_valid);
      end else if (capture_valid && cap_count_q != '1) begin
        cap_count_q <= cap_count_q + 1'b1;
      end

      unique case (bus_state_q)
        BUS_IDLE: begin
          if (arm_request && arm_refused) begin
            bus_state_q <= BUS_RESP;
            rsp_q.ready <= 1'b1;
            rsp_q.error <= 1'b1;
          end else if (arm_request) begin
            bus_state_q   <= BUS_ARM;
            arm_is_step_q <= (offset == REG_STEP_ARM);
            arm_count_q   <= '0;
          end else if (access) begin
            bus_state_q <= BUS_RESP;
            rsp_q.ready <= 1'b1;
            rsp_q.error <= reg_req.addr[SHADOW_BIT] || (is_write ? !write_hit : !read_hit);
            rsp_q.rdata <= (is_write || reg_req.addr[SHADOW_BIT]) ? '0 : read_data;
            if (!is_write && offset == REG_U_NS_LO) begin
              snap_u_hi_q   <= wall_u_q[ADD_LAT-1][TIME_FRAC_W+32+:32];
              snap_u_frac_q <= wall_u_q[ADD_LAT-1][TIME_FRAC_W-1:0];
              snap_w_q      <= wall;
              snap_epoch_q  <= wall_epoch_q[ADD_LAT-1];
            end
            if (is_write && !reg_req.addr[SHADOW_BIT]) begin
              unique case (offset)
                REG_CTRL: begin
                  pps_out_en_q <= reg_req.wdata[CTRL_PPS_OUT_EN];
                  pps_in_en_q  <= reg_req.wdata[CTRL_PPS_IN_EN];
                end
                REG_RATE_INCR_LO: rate_incr_reg_q[31:0] <= reg_req.wdata;
                REG_RATE_INCR_HI: rate_incr_reg_q[INCR_W-1:32] <= reg_req.wdata[INCR_W-33:0];
                REG_RATE_TIME_LO: rate_time_reg_q[31:0] <= reg_req.wdata;
                REG_RATE_TIME_HI: rate_time_reg_q[63:32] <= reg_req.wdata;
                REG_STEP_DELTA_FRAC:
                step_delta_reg_q[TIME_FRAC_W-1:0] <= reg_req.wdata[TIME_FRAC_W-1:0];
                REG_STEP_DELTA_LO: step_delta_reg_q[TIME_FRAC_W+:32] <= reg_req.wdata;
                REG_STEP_DELTA_HI: step_delta_reg_q[TIME_FRAC_W+32+:32] <= reg_req.wdata;
                REG_STEP_TIME_LO: step_time_reg_q[31:0] <= reg_req.wdata;
                REG_STEP_TIME_HI: step_time_reg_q[63:32] <= reg_req.wdata;
                REG_PPS_WIDTH: pps_width_q <= reg_req.wdata;
                default: ;
              endcase
            end
          end
        end
        BUS_ARM: begin
          arm_count_q <= arm_count_q + 1'b1;
          if (arm_done) begin
            bus_state_q <= BUS_RESP;
            rsp_q.ready <= 1'b1;
          end
        end
        default: begin
          bus_state_q <= BUS_IDLE;
        end
      endcase
    end
  end

  assign reg_rsp = rsp_q;

  always_comb begin
    irq_src            = '0;
    irq_src.time_event = capture_valid || step_hit || rate_hit || pps_started;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rsp_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |=> !reg_rsp.ready);

  a_refused_arm_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_request && arm_refused |=> !arm_busy && reg_rsp.ready && reg_rsp.error);

  a_rsp_only_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.ready |-> reg_req.valid);
`endif

endmodule
