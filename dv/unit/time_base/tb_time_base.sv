// ============================================================================
// tb_time_base.sv : time base counting, messages, steps, rate and PPS
// ============================================================================

module tb_time_base;

  import gsb_pkg::*;

  timeunit 1ps; timeprecision 1fs;

  localparam int NP = 2;

  function automatic gsb_cfg_t tb_cfg();
    gsb_cfg_t cfg;
    cfg           = GSB_CFG_SMALL;
    cfg.num_ports = NP;
    return cfg;
  endfunction

  localparam gsb_cfg_t CFG = tb_cfg();

  localparam longint CORE_PERIOD_FS = 2083333;
  localparam int PPS_PERIOD = 20000;  // ns of W, shortened for simulation
  localparam int PPS_WIDTH = 100;  // core cycles
  localparam int PPS_LATENCY = 5;  // cycles from W reaching a second to pps_out
  localparam int RATE_DELAY = 8;  // cycles on the old increment after the hit
  localparam int MAX_CYCLES = 200000;
  localparam logic [41:0] INCR_NOMINAL = 42'h215_5555_5555;

  // --------------------------------------------------------------------------
  // Clock and design
  // --------------------------------------------------------------------------
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;
  int                       errors = 0;
  int                       cycle = 0;

  gsb_reg_req_t             reg_req;
  gsb_reg_rsp_t             reg_rsp;
  gsb_commit_t              commit;
  logic         [GEN_W-1:0] generation;
  logic                     barrier_pending;
  logic         [   NP-1:0] port_in_reset;
  logic                     tc_valid        [NP];
  gsb_tc_msg_t              tc_msg          [NP];
  logic                     tc_ready        [NP];
  logic         [   NP-1:0] port_unsynced;
  gsb_ts_t                  now;
  logic                     pps_in;
  logic                     pps_out;
  gsb_irq_src_t             irq_src;

  initial begin
    forever begin
      #(1fs * (CORE_PERIOD_FS / 2)) clk = 1'b1;
      #(1fs * (CORE_PERIOD_FS - CORE_PERIOD_FS / 2)) clk = 1'b0;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  gsb_time_base #(
      .CFG          (CFG),
      .reg_req_t    (gsb_reg_req_t),
      .reg_rsp_t    (gsb_reg_rsp_t),
      .PPS_PERIOD_NS(64'(PPS_PERIOD))
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit         (commit),
      .generation     (generation),
      .barrier_pending(barrier_pending),
      .port_in_reset  (port_in_reset),
      .tc_valid       (tc_valid),
      .tc_msg         (tc_msg),
      .tc_ready       (tc_ready),
      .port_unsynced  (port_unsynced),
      .now            (now),
      .pps_in         (pps_in),
      .pps_out        (pps_out),
      .irq_src        (irq_src)
  );

  // --------------------------------------------------------------------------
  // Reference model of U, epoch and offsets
  // --------------------------------------------------------------------------
  // The model keeps U with the full 40-bit fraction and is started from the
  // first nonzero U after reset. Every cycle is then compared exactly.
  logic      [      127:0] model_acc;
  logic      [       41:0] model_incr;
  logic      [       41:0] model_rate_incr;
  gsb_time_t               model_rate_u;
  bit                      model_rate_armed = 1'b0;
  int                      model_rate_switch = -1;
  gsb_time_t               model_step_u;
  logic      [EPOCH_W-1:0] model_step_epoch;
  bit                      model_step_armed = 1'b0;
  bit                      model_step_applied = 1'b0;
  gsb_time_t               model_step_hit_u;
  bit                      model_rate_applied = 1'b0;
  gsb_time_t               model_rate_hit_u;
  logic      [EPOCH_W-1:0] model_epoch;
  gsb_time_t               model_offset            [         4];
  bit                      model_running = 1'b0;
  gsb_ts_t                 now_hist                [MAX_CYCLES];
  gsb_time_t               model_u_hist            [MAX_CYCLES];
  logic      [EPOCH_W-1:0] model_epoch_hist        [MAX_CYCLES];
  int                      rate_hits = 0;
  int                      step_hits = 0;

  function automatic gsb_time_t model_u();
    return model_acc[TIME_W+24-1:24];
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      model_running = 1'b0;
      model_incr    = INCR_NOMINAL;
      model_epoch   = '0;
      for (int e = 0; e < 4; e++) model_offset[e] = '0;
      model_step_applied = 1'b0;
      model_rate_applied = 1'b0;
    end else begin
      now_hist[cycle] = now;
      if (!model_running && now.u != '0) begin
        model_running = 1'b1;
        model_acc     = 128'(model_incr);
      end else if (model_running) begin
        if (model_rate_switch >= 0 && cycle >= model_rate_switch) begin
          model_incr        = model_rate_incr;
          model_rate_switch = -1;
        end
        model_acc = model_acc + 128'(model_incr);
      end

      if (model_running) begin
        if (now.u != model_u()) begin
          $display("ERROR: cycle %0d U 0x%0h, model 0x%0h", cycle, now.u, model_u());
          errors++;
        end

        // step and rate hits on the observed U
        if (model_step_armed && now.u >= model_step_u) begin
          model_step_armed   = 1'b0;
          model_step_applied = 1'b1;
          model_step_hit_u   = now.u;
          model_epoch        = model_step_epoch;
          step_hits++;
        end
        if (model_rate_armed && now.u >= model_rate_u) begin
          model_rate_armed   = 1'b0;
          model_rate_applied = 1'b1;
          model_rate_hit_u   = now.u;
          model_rate_switch  = cycle + RATE_DELAY;
          rate_hits++;
        end
        if (now.epoch != model_epoch || !now.locked) begin
          $display("ERROR: cycle %0d epoch %0d locked %0d, model epoch %0d", cycle, now.epoch,
                   now.locked, model_epoch);
          errors++;
        end
      end
      model_u_hist[cycle]     = model_running ? model_u() : '0;
      model_epoch_hist[cycle] = model_epoch;
    end
  end

  // --------------------------------------------------------------------------
  // Port channel monitors
  // --------------------------------------------------------------------------
  typedef struct {
    logic [GEN_W-1:0] gen;
    gsb_time_t        u;
  } commit_expect_t;

  commit_expect_t commit_expect       [NP] [$];
  int             samples             [NP];
  int             last_sample_cycle   [NP];
  int             syncs               [NP];
  int             steps_seen          [NP];
  int             rates_seen          [NP];
  int             commits_seen        [NP];
  bit             need_sync           [NP];
  bit             expect_step         [NP];
  bit             expect_rate         [NP];
  bit             ready_random = 1'b0;
  bit             disturbed           [NP];
  int             gap_count           [NP];

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) begin
        need_sync[p] = 1'b1;
        commit_expect[p].delete();
      end
    end else if (commit.valid) begin
      for (int p = 0; p < NP; p++) begin
        if (!need_sync[p] && !port_in_reset[p]) begin
          commit_expect[p].push_back('{gen: commit.gen, u: now.u + TIME_W'(model_incr >> 19)});
        end
      end
    end
  end

  // Unsynchronized flag against the messages offered
  for (genvar p = 0; p < NP; p++) begin : g_unsynced
    logic unsynced_q;

    always @(negedge clk) begin
      if (rst_n && !port_in_reset[p]) begin
        if (port_unsynced[p] && tc_valid[p] && tc_msg[p].kind != TC_SAMPLE) begin
          $display("ERROR: port %0d offers kind %0d while unsynchronized", p, tc_msg[p].kind);
          errors++;
        end
        if (unsynced_q && !port_unsynced[p] && !(tc_valid[p] && tc_msg[p].kind == TC_SYNC)) begin
          $display("ERROR: port %0d synchronized without a SYNC", p);
          errors++;
        end
        if (!unsynced_q && port_unsynced[p]) begin
          $display("ERROR: port %0d lost its SYNC outside a reset", p);
          errors++;
        end
      end
      unsynced_q = !rst_n || port_in_reset[p] || port_unsynced[p];
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_monitor
    always @(negedge clk) begin
      if (rst_n && port_in_reset[p]) begin
        need_sync[p] = 1'b1;
        commit_expect[p].delete();
      end
      if (ready_random || port_in_reset[p] || (tc_valid[p] && tc_ready[p] && tc_msg[p].kind != TC_SAMPLE)) begin
        disturbed[p] = 1'b1;
      end
      if (rst_n && tc_valid[p] && tc_ready[p]) begin
        if (need_sync[p] && tc_msg[p].kind != TC_SYNC) begin
          $display("ERROR: port %0d kind %0d before SYNC", p, tc_msg[p].kind);
          errors++;
        end
        unique case (tc_msg[p].kind)
          TC_SAMPLE: begin
            if (tc_msg[p].u != now.u || tc_msg[p].epoch != now.epoch) begin
              $display("ERROR: port %0d sample U 0x%0h, now 0x%0h", p, tc_msg[p].u, now.u);
              errors++;
            end
            // a sample every SAMPLE_PERIOD cycles, a multiple of it after a skip
            if (samples[p] > 0 && (cycle - last_sample_cycle[p]) % SAMPLE_PERIOD != 0) begin
              $display("ERROR: port %0d samples %0d cycles apart", p, cycle - last_sample_cycle[p]);
              errors++;
            end
            if (!disturbed[p] && samples[p] > 0) begin
              if (cycle - last_sample_cycle[p] != SAMPLE_PERIOD) begin
                $display("ERROR: port %0d sample gap of %0d cycles", p,
                         cycle - last_sample_cycle[p]);
                errors++;
              end
              gap_count[p]++;
            end
            samples[p]++;
            last_sample_cycle[p] = cycle;
            disturbed[p]         = 1'b0;
          end
          TC_SYNC: begin
            if (barrier_pending || tc_msg[p].barrier_pending || tc_msg[p].gen != generation
                || tc_msg[p].epoch != now.epoch || tc_msg[p].incr != model_incr
                || tc_msg[p].u > now.u) begin
              $display("ERROR: port %0d SYNC fields", p);
              errors++;
            end
            need_sync[p] = 1'b0;
            syncs[p]++;
          end
          TC_COMMIT: begin
            commit_expect_t expected;
            if (commit_expect[p].size() == 0) begin
              $display("ERROR: port %0d unexpected COMMIT", p);
              errors++;
            end else begin
              expected = commit_expect[p].pop_front();
              if (tc_msg[p].gen != expected.gen || tc_msg[p].u != expected.u) begin
                $display("ERROR: port %0d COMMIT gen %0d T_c 0x%0h, expected %0d 0x%0h", p,
                         tc_msg[p].gen, tc_msg[p].u, expected.gen, expected.u);
                errors++;
              end
            end
            commits_seen[p]++;
          end
          TC_STEP: begin
            if (tc_msg[p].u != model_step_u || tc_msg[p].epoch != model_step_epoch) begin
              $display("ERROR: port %0d STEP U 0x%0h epoch %0d", p, tc_msg[p].u, tc_msg[p].epoch);
              errors++;
            end
            expect_step[p] = 1'b0;
            steps_seen[p]++;
          end
          TC_RATE: begin
            if (tc_msg[p].u != model_rate_u || tc_msg[p].incr != model_rate_incr) begin
              $display("ERROR: port %0d RATE U 0x%0h incr 0x%0h", p, tc_msg[p].u, tc_msg[p].incr);
              errors++;
            end
            expect_rate[p] = 1'b0;
            rates_seen[p]++;
          end
          default: begin
            $display("ERROR: port %0d unknown kind", p);
            errors++;
          end
        endcase
      end
    end

    // random backpressure when enabled
    always @(posedge clk) begin
      #1ps;
      tc_ready[p] <= !port_in_reset[p] && (!ready_random || ($urandom_range(0, 3) != 0));
    end
  end

  // --------------------------------------------------------------------------
  // PPS monitors
  // --------------------------------------------------------------------------
  // Expected rising edges are PPS_LATENCY cycles after the first cycle whose
  // W = U + OFFSET[epoch] is at or past a whole period. W is signed, and the
  // whole periods are the multiples of PPS_PERIOD, zero and negative ones
  // included, so the period index is a floor division.
  int           pps_expect          [$];
  int           pps_rises = 0;
  int           pps_high_cycles = 0;
  longint       last_wall_ns = 0;
  bit           prev_pps = 1'b0;
  logic   [1:0] prev_epoch = '0;
  bit           pps_check = 1'b1;

  function automatic longint period_index(input longint wall_ns);
    if (wall_ns >= 0) return wall_ns / PPS_PERIOD;
    return -((-wall_ns + PPS_PERIOD - 1) / PPS_PERIOD);
  endfunction

  always @(negedge clk) begin
    longint wall_ns;
    if (rst_n && model_running && pps_check) begin
      wall_ns = longint'(64'((now.u + model_offset[now.epoch]) >> TIME_FRAC_W));
      if (period_index(wall_ns) != period_index(last_wall_ns) && wall_ns > last_wall_ns
          && now.epoch == prev_epoch) begin
        pps_expect.push_back(cycle + PPS_LATENCY);
      end
      last_wall_ns = wall_ns;
      prev_epoch   = now.epoch;

      if (pps_out && !prev_pps) begin
        pps_rises++;
        if (pps_expect.size() == 0 || pps_expect[0] != cycle) begin
          $display("ERROR: pps_out rose at cycle %0d, expected %0d", cycle,
                   (pps_expect.size() == 0) ? -1 : pps_expect[0]);
          errors++;
        end
        if (pps_expect.size() != 0) void'(pps_expect.pop_front());
        pps_high_cycles = 0;
      end else if (pps_expect.size() != 0 && pps_expect[0] < cycle) begin
        $display("ERROR: no pps_out rise at cycle %0d", pps_expect[0]);
        errors++;
        void'(pps_expect.pop_front());
      end
      if (pps_out) pps_high_cycles++;
      if (!pps_out && prev_pps && pps_high_cycles != PPS_WIDTH) begin
        $display("ERROR: pps_out high for %0d cycles", pps_high_cycles);
        errors++;
      end
      prev_pps = pps_out;
    end
  end

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task automatic reg_access(input bit write, input logic [15:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    @(posedge clk);
    #1ps;
    reg_req = '{valid: 1'b1, write: write, addr: {BLK_TIME, offset}, wdata: data};
    do @(posedge clk); while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    #1ps;
    reg_req = '0;
  endtask

  task automatic reg_write(input logic [15:0] offset, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b1, offset, data, rdata, error);
    if (error) begin
      $display("ERROR: write 0x%0h answered with error", offset);
      errors++;
    end
  endtask

  task automatic reg_read(input logic [15:0] offset, output logic [31:0] data);
    bit error;
    reg_access(1'b0, offset, '0, data, error);
    if (error) begin
      $display("ERROR: read 0x%0h answered with error", offset);
      errors++;
    end
  endtask

  task automatic expect_error(input bit write, input logic [15:0] offset);
    logic [31:0] rdata;
    bit          error;
    reg_access(write, offset, 32'h1234_5678, rdata, error);
    if (!error) begin
      $display("ERROR: access 0x%0h (write %0d) not answered with error", offset, write);
      errors++;
    end
  endtask

  // An ARM write of a kind is refused until ARM_GUARD_NS after its last
  // apply. Sequences that plan a change from the wall time wait that out first.
  function automatic bit apply_guarded(input bit is_step, input gsb_time_t u,
                                       input gsb_time_t margin);
    localparam gsb_time_t GUARD_U = TIME_W'(ARM_GUARD_NS) << TIME_FRAC_W;
    if (is_step) return model_step_applied && u - model_step_hit_u < GUARD_U + margin;
    else return model_rate_applied && u - model_rate_hit_u < GUARD_U + margin;
  endfunction

  task automatic read_wall(output logic [63:0] wall_ns);
    logic [31:0] word;
    do @(negedge clk);
    while (apply_guarded(1'b1, now.u, TIME_W'(64) << TIME_FRAC_W)
        || apply_guarded(1'b0, now.u, TIME_W'(64) << TIME_FRAC_W));
    reg_read(16'h010, word);
    reg_read(16'h020, wall_ns[31:0]);
    reg_read(16'h024, wall_ns[63:32]);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Arm a rate change or step at a wall time and update the model as the
  // design must: U_apply = TIME - OFFSET[current epoch].
  task automatic arm_rate(input logic [41:0] incr, input logic [63:0] wall_ns);
    reg_write(16'h040, incr[31:0]);
    reg_write(16'h044, 32'(incr[41:32]));
    reg_write(16'h048, wall_ns[31:0]);
    reg_write(16'h04C, wall_ns[63:32]);
    model_rate_incr = incr;
    model_rate_u    = {wall_ns, 16'h0} - model_offset[model_epoch];
    for (int p = 0; p < NP; p++) expect_rate[p] = 1'b1;
    reg_write(16'h050, 32'h1);
    model_rate_armed = 1'b1;
  endtask

  task automatic arm_step(input gsb_time_t delta, input logic [63:0] wall_ns);
    reg_write(16'h060, 32'(delta[15:0]));
    reg_write(16'h064, delta[47:16]);
    reg_write(16'h068, delta[79:48]);
    reg_write(16'h06C, wall_ns[31:0]);
    reg_write(16'h070, wall_ns[63:32]);
    model_step_u                   = {wall_ns, 16'h0} - model_offset[model_epoch];
    model_step_epoch               = model_epoch + 1'b1;
    model_offset[model_step_epoch] = model_offset[model_epoch] + delta;
    for (int p = 0; p < NP; p++) expect_step[p] = 1'b1;
    reg_write(16'h074, 32'h1);
    model_step_armed = 1'b1;
  endtask

  // Program a rate change or a step without arming it, so that the ARM write
  // can be timed by the caller. The model follows at the ARM write.
  task automatic set_rate(input logic [41:0] incr, input logic [63:0] wall_ns);
    reg_write(16'h040, incr[31:0]);
    reg_write(16'h044, 32'(incr[41:32]));
    reg_write(16'h048, wall_ns[31:0]);
    reg_write(16'h04C, wall_ns[63:32]);
  endtask

  task automatic set_step(input gsb_time_t delta, input logic [63:0] wall_ns);
    reg_write(16'h060, 32'(delta[15:0]));
    reg_write(16'h064, delta[47:16]);
    reg_write(16'h068, delta[79:48]);
    reg_write(16'h06C, wall_ns[31:0]);
    reg_write(16'h070, wall_ns[63:32]);
  endtask

  // Wait until U is at most lead cycles short of due_u
  task automatic wait_until_near(input gsb_time_t due_u, input int lead);
    gsb_time_t per_cycle;
    per_cycle = TIME_W'(model_incr >> 24);
    do @(negedge clk); while (now.u + per_cycle * TIME_W'(lead) < due_u);
  endtask

  task automatic check_snapshot();
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] frac;
    logic [31:0] wlo;
    logic [31:0] whi;
    logic [31:0] wfrac;
    logic [31:0] epoch;
    gsb_time_t u;
    gsb_time_t w;
    reg_read(16'h010, lo);
    reg_read(16'h014, hi);
    reg_read(16'h018, frac);
    reg_read(16'h020, wlo);
    reg_read(16'h024, whi);
    reg_read(16'h028, wfrac);
    reg_read(16'h02C, epoch);
    u = {hi, lo, frac[15:0]};
    w = {whi, wlo, wfrac[15:0]};
    if (w != u + model_offset[epoch[1:0]]) begin
      $display("ERROR: snapshot W 0x%0h, U 0x%0h epoch %0d", w, u, epoch);
      errors++;
    end
    for (int e = 0; e < 4; e++) begin
      reg_read(16'(16'h080 + 16 * e), frac);
      reg_read(16'(16'h084 + 16 * e), lo);
      reg_read(16'(16'h088 + 16 * e), hi);
      if ({hi, lo, frac[15:0]} != model_offset[e]) begin
        $display("ERROR: OFFSET[%0d] 0x%0h, model 0x%0h", e, {hi, lo, frac[15:0]}, model_offset[e]);
        errors++;
      end
    end
  endtask

  // PPS input edge in the middle of a cycle. The capture must hold the model
  // U of the core edge before the input edge, the epoch in force there and
  // that U plus the offset of that epoch.
  task automatic pps_pulse();
    int               edge_cycle;
    logic      [31:0] word;
    gsb_time_t        cap_u;
    gsb_time_t        cap_w;
    gsb_time_t        expected_u;
    gsb_time_t        expected_w;
    logic      [ 1:0] expected_epoch;
    @(negedge clk);
    #(1ps * $urandom_range(1, 900));
    pps_in     = 1'b1;
    edge_cycle = cycle;
    wait_cycles(20);
    pps_in = 1'b0;
    reg_read(16'h0D0, word);
    cap_u[47:16] = word;
    reg_read(16'h0D4, word);
    cap_u[79:48] = word;
    reg_read(16'h0D8, word);
    cap_u[15:0] = word[15:0];
    reg_read(16'h0E0, word);
    cap_w[47:16] = word;
    reg_read(16'h0E4, word);
    cap_w[79:48] = word;
    reg_read(16'h0E8, word);
    cap_w[15:0] = word[15:0];
    reg_read(16'h0DC, word);
    expected_u     = model_u_hist[edge_cycle];
    expected_epoch = model_epoch_hist[edge_cycle];
    expected_w     = expected_u + model_offset[expected_epoch];
    if (cap_u != expected_u || cap_w != expected_w || word[1:0] != expected_epoch) begin
      $display("ERROR: PPS capture U 0x%0h W 0x%0h epoch %0d, expected U 0x%0h W 0x%0h epoch %0d",
               cap_u, cap_w, word[1:0], expected_u, expected_w, expected_epoch);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset cases
  // --------------------------------------------------------------------------
  // U counts from its reset value of zero and adds the increment in every
  // core cycle, also in the cycles right after a reset ends.
  task automatic reset_count_case();
    gsb_time_t per_cycle_low;
    gsb_time_t previous;
    per_cycle_low = TIME_W'(INCR_NOMINAL >> 24);
    wait_cycles(1000);
    @(posedge clk);
    #1ps;
    rst_n = 1'b0;
    wait_cycles(5);
    #1ps;
    rst_n = 1'b1;
    for (int p = 0; p < NP; p++) samples[p] = 0;
    @(negedge clk);
    previous = now.u;
    for (int k = 1; k <= 12; k++) begin
      @(negedge clk);
      if (now.u - previous != per_cycle_low && now.u - previous != per_cycle_low + 1) begin
        $display("ERROR: cycle %0d after the reset, U advanced by 0x%0h, expected 0x%0h or one more",
                 k, now.u - previous, per_cycle_low);
        errors++;
      end
      previous = now.u;
    end
  endtask

  // A core reset that spans two rising edges, as the shortest one released
  // through the two-stage reset synchronizer does, after W has passed a
  // whole second. W restarts from zero, so no PPS pulse or event is due for
  // a whole period, and a U_NS_LO read in the first cycle after the reset
  // returns a U close to zero.
  int time_event_count = 0;

  always @(negedge clk) begin
    if (rst_n && irq_src.time_event) time_event_count++;
  end

  task automatic short_reset_case();
    logic [31:0] word;
    int          pulses;
    int          time_events;
    reg_write(16'h0C0, PPS_WIDTH);
    do @(negedge clk); while ((now.u >> TIME_FRAC_W) < TIME_W'(PPS_PERIOD * 3 / 2));
    if (pps_rises == 0) begin
      $display("ERROR: no PPS pulse before the reset");
      errors++;
    end

    @(posedge clk);
    #1ps;
    rst_n = 1'b0;
    @(posedge clk);
    @(posedge clk);
    #1ps;
    rst_n   = 1'b1;
    reg_req = '{valid: 1'b1, write: 1'b0, addr: {BLK_TIME, 16'h010}, wdata: '0};
    time_events = time_event_count;
    for (int p = 0; p < NP; p++) samples[p] = 0;
    do @(posedge clk); while (!reg_rsp.ready);
    word = reg_rsp.rdata;
    #1ps;
    reg_req = '0;
    if (word >= 32'd100) begin
      $display("ERROR: U_NS_LO read in the first cycle after the reset returned %0d ns", word);
      errors++;
    end

    pulses = 0;
    for (int c = 0; c < 3000; c++) begin
      @(negedge clk);
      if (pps_out) pulses++;
    end
    time_events = time_event_count - time_events;
    if (pulses != 0 || time_events != 0) begin
      $display("ERROR: after the reset pps_out high for %0d cycles and %0d time_event pulses",
               pulses, time_events);
      errors++;
    end
    reg_read(16'h008, word);
    if (word != 32'h0) begin
      $display("ERROR: EVENT 0x%0h after the reset, W below one second", word);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Snapshot cycle
  // --------------------------------------------------------------------------
  // U of a cycle counted from the one in which rst_n rises, with the reset
  // increment and the fraction cut to 16 bits
  function automatic gsb_time_t counted_u(input int cycles);
    logic [127:0] acc = 128'(cycles) * 128'(INCR_NOMINAL);
    return acc[TIME_W+24-1:24];
  endfunction

  // U of the snapshot is that of the third cycle before the read
  localparam int SNAPSHOT_LAG = 3;

  int release_cycle = 0;
  int snapshots = 0;

  task automatic core_reset();
    @(posedge clk);
    #1ps;
    rst_n = 1'b0;
    wait_cycles(3);
    #1ps;
    rst_n         = 1'b1;
    release_cycle = cycle;
    for (int p = 0; p < NP; p++) samples[p] = 0;
  endtask

  // U_NS_LO read accepted a given number of cycles after the release cycle,
  // the rest of the snapshot read later, all against the counted U
  task automatic snapshot_read(input int after_release, input int hold);
    logic      [31:0] lo;
    logic      [31:0] hi;
    logic      [31:0] frac;
    logic      [31:0] wlo;
    logic      [31:0] whi;
    logic      [31:0] wfrac;
    logic      [31:0] epoch;
    int               accepted;
    gsb_time_t        expected;
    gsb_time_t        u;
    gsb_time_t        w;

    while (cycle < release_cycle + after_release) begin
      @(posedge clk);
      #1ps;
    end
    reg_req  = '{valid: 1'b1, write: 1'b0, addr: {BLK_TIME, 16'h010}, wdata: '0};
    accepted = cycle;
    do @(negedge clk); while (!reg_rsp.ready);
    lo = reg_rsp.rdata;
    @(posedge clk);
    #1ps;
    reg_req = '0;

    wait_cycles(hold);
    reg_read(16'h014, hi);
    reg_read(16'h018, frac);
    reg_read(16'h020, wlo);
    reg_read(16'h024, whi);
    reg_read(16'h028, wfrac);
    reg_read(16'h02C, epoch);
    u        = {hi, lo, frac[15:0]};
    w        = {whi, wlo, wfrac[15:0]};
    expected = counted_u((accepted - release_cycle >= SNAPSHOT_LAG) ? accepted - release_cycle - SNAPSHOT_LAG : 0);
    snapshots++;
    if (u != expected || w != expected || epoch != 32'h0) begin
      int lag = -1;
      for (int k = accepted - release_cycle; k >= 0 && lag < 0; k--) begin
        if (counted_u(k) == u) lag = accepted - release_cycle - k;
      end
      $display("ERROR: U_NS_LO read %0d cycles after the reset: U 0x%0h W 0x%0h epoch %0d, expected U 0x%0h",
               accepted - release_cycle, u, w, epoch, expected);
      if (lag >= 0) $display("ERROR: the snapshot U is that of %0d cycles before the read, not %0d", lag, SNAPSHOT_LAG);
      errors++;
    end
  endtask

  // Reads in the first cycles after a reset, then at random cycles
  task automatic snapshot_cycle_case();
    for (int n = 0; n < 6; n++) begin
      core_reset();
      snapshot_read(n, $urandom_range(0, 40));
    end
    core_reset();
    for (int i = 0; i < 12; i++) begin
      snapshot_read(cycle - release_cycle + $urandom_range(1, 3000), $urandom_range(0, 300));
    end
    $display("snapshot_cycle: %0d snapshots checked", snapshots);
  endtask

  // CTRL.CLEAR written at cycle offsets around the cycle in which a pps_in
  // edge is captured, that is the cycle of its time_event pulse. The clear
  // comes first, so CAP_COUNT reads 1 when the capture falls in the accept
  // cycle of the write or later, and 0 when it falls earlier. Each trial
  // starts with a capture of its own, so a lost clear shows as well.
  int capture_cycle = -1;

  always @(negedge clk) begin
    if (rst_n && irq_src.time_event) capture_cycle = cycle;
  end

  task automatic pps_edge(input int high_cycles);
    @(negedge clk);
    pps_in = 1'b1;
    wait_cycles(high_cycles);
    @(negedge clk);
    pps_in = 1'b0;
  endtask

  task automatic cap_clear_case();
    logic [31:0] word;
    int          accept_cycle;
    int          start_cycle;
    int          expected;
    int          earlier;
    int          same;
    int          later;
    earlier = 0;
    same    = 0;
    later   = 0;
    for (int lead = 0; lead < 16; lead++) begin
      pps_edge(10);
      wait_cycles(20);
      reg_write(16'h008, 32'hF);
      start_cycle = cycle;

      // edge, then the write lead cycles later
      @(negedge clk);
      pps_in = 1'b1;
      wait_cycles(lead + 1);
      #1ps;
      reg_req = '{valid: 1'b1, write: 1'b1, addr: {BLK_TIME, 16'h000}, wdata: 32'h103};
      @(negedge clk);
      accept_cycle = cycle;
      @(negedge clk);
      if (!reg_rsp.ready) begin
        $display("ERROR: CLEAR write not answered in the cycle after it was presented");
        errors++;
      end
      @(posedge clk);
      #1ps;
      reg_req = '0;
      wait_cycles(30);
      @(negedge clk);
      pps_in = 1'b0;
      wait_cycles(5);

      if (capture_cycle <= start_cycle) begin
        $display("ERROR: trial %0d, no capture seen", lead);
        errors++;
        continue;
      end
      expected = (capture_cycle >= accept_cycle) ? 1 : 0;
      if (capture_cycle < accept_cycle) earlier++;
      else if (capture_cycle == accept_cycle) same++;
      else later++;
      reg_read(16'h0EC, word);
      if (word != 32'(expected)) begin
        $display("ERROR: capture %0d cycles after the CLEAR write, CAP_COUNT %0d, expected %0d",
                 capture_cycle - accept_cycle, word, expected);
        errors++;
      end
      reg_read(16'h008, word);
      if (word != 32'h1) begin
        $display("ERROR: EVENT 0x%0h after a capture around a CLEAR write", word);
        errors++;
      end
    end
    if (earlier == 0 || same == 0 || later == 0) begin
      $display("ERROR: CLEAR write: %0d captures before, %0d in, %0d after its cycle", earlier,
               same, later);
      errors++;
    end
    $display("CLEAR write: %0d captures before, %0d in, %0d after its cycle", earlier, same,
             later);
  endtask

  // --------------------------------------------------------------------------
  // Capture precision
  // --------------------------------------------------------------------------
  // The fraction of the nominal increment repeats every three cycles, so
  // edges a cycle apart in phase cover every rounding of U. A rate change and
  // a step below zero then move the increment, the epoch and the sign of W.
  task automatic cap_exact_case();
    logic [63:0] wall_ns;
    logic [31:0] word;
    pps_check = 1'b0;
    for (int i = 0; i < 12; i++) begin
      pps_pulse();
      wait_cycles(30 + i % 3);
    end

    read_wall(wall_ns);
    arm_rate(INCR_NOMINAL + 42'd2_000_001, wall_ns + 1000);
    arm_step(-{64'd50_000, 16'h1234}, wall_ns + 2000);
    wait_cycles(1500);
    if (rate_hits != 1 || step_hits != 1) begin
      $display("ERROR: %0d rate changes and %0d steps applied", rate_hits, step_hits);
      errors++;
    end
    for (int i = 0; i < 12; i++) begin
      pps_pulse();
      wait_cycles(30 + i % 3);
    end

    reg_read(16'h0EC, word);
    if (word != 32'd24) begin
      $display("ERROR: CAP_COUNT %0d after 24 edges", word);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Whole seconds below zero
  // --------------------------------------------------------------------------
  // A step takes W to 8,000 ns before -PPS_PERIOD, and a second one, armed
  // past that second, to -6,000 ns. Pulses are due at -PPS_PERIOD, zero and
  // PPS_PERIOD, each far from the search that follows a step.
  function automatic longint model_wall_ns();
    return longint'(64'((now.u + model_offset[model_epoch]) >> TIME_FRAC_W));
  endfunction

  task automatic pps_negative_case();
    logic [63:0] wall_ns;
    logic [63:0] target;
    int          rises;
    reg_write(16'h0C0, PPS_WIDTH);
    rises = pps_rises;

    read_wall(wall_ns);
    target = wall_ns + 1000;
    arm_step({64'(-PPS_PERIOD - 8000) - target, 16'h0}, target);
    do @(negedge clk); while (step_hits != 1 || model_wall_ns() < -PPS_PERIOD + 3000);

    read_wall(wall_ns);
    target = wall_ns + 1000;
    arm_step({64'(-6000) - target, 16'h0}, target);
    do @(negedge clk); while (step_hits != 2 || model_wall_ns() < PPS_PERIOD + 2000);

    if (pps_rises - rises != 3 || pps_expect.size() != 0) begin
      $display("ERROR: %0d PPS pulses from -%0d ns to %0d ns, expected 3", pps_rises - rises,
               PPS_PERIOD, PPS_PERIOD);
      errors++;
    end
    $display("%0d PPS pulses from -%0d ns to %0d ns", pps_rises - rises, PPS_PERIOD, PPS_PERIOD);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  string test_name;

  initial begin
    logic [63:0] wall_ns;
    logic [31:0] word;
    int          commits_sent;
    int          extra_steps;
    int          extra_rates;

    reg_req         = '0;
    extra_steps     = 0;
    extra_rates     = 0;
    commit          = '0;
    generation      = '0;
    barrier_pending = 1'b0;
    port_in_reset   = '0;
    pps_in          = 1'b0;
    commits_sent    = 0;
    for (int p = 0; p < NP; p++) begin
      samples[p]      = 0;
      syncs[p]        = 0;
      steps_seen[p]   = 0;
      rates_seen[p]   = 0;
      commits_seen[p] = 0;
      expect_step[p]  = 1'b0;
      expect_rate[p]  = 1'b0;
      disturbed[p]    = 1'b1;
      gap_count[p]    = 0;
    end

    #2ps;
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset cases run alone
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (test_name != "") begin
      if (test_name == "reset_count") reset_count_case();
      else if (test_name == "short_reset") short_reset_case();
      else if (test_name == "cap_clear") cap_clear_case();
      else if (test_name == "cap_exact") cap_exact_case();
      else if (test_name == "pps_negative") pps_negative_case();
      else if (test_name == "snapshot_cycle") snapshot_cycle_case();
      else begin
        $display("ERROR: unknown test %s", test_name);
        errors++;
      end
      if (errors == 0) $display("TEST PASSED");
      else $fatal(1, "TEST FAILED: %0d errors", errors);
      $finish;
    end

    // first access right after reset, and register errors
    reg_read(16'h034, word);
    if (word != 32'h215) begin
      $display("ERROR: INCR_HI 0x%0h after reset", word);
      errors++;
    end
    expect_error(1'b0, 16'h0F0);
    expect_error(1'b1, 16'h004);
    expect_error(1'b1, 16'h010);
    expect_error(1'b0, 16'h8000);
    reg_write(16'h0C0, PPS_WIDTH);
    wait_cycles(300);
    for (int p = 0; p < NP; p++) begin
      if (syncs[p] != 1 || samples[p] < 2) begin
        $display("ERROR: port %0d %0d SYNC and %0d samples after reset", p, syncs[p], samples[p]);
        errors++;
      end
    end
    check_snapshot();

    // commits, also back to back and under backpressure
    for (int i = 0; i < 6; i++) begin
      @(posedge clk);
      #1ps;
      generation = generation + 1'b1;
      commit     = '{valid: 1'b1, gen: generation, map_swap: 1'b0};
      commits_sent++;
      @(posedge clk);
      #1ps;
      commit = '0;
      if (i == 2) ready_random = 1'b1;
      wait_cycles((i % 2 == 0) ? 1 : 40);
    end
    wait_cycles(200);
    ready_random = 1'b0;

    // rate change, then a step, each at a programmed wall time
    read_wall(wall_ns);
    arm_rate(INCR_NOMINAL + 42'd2_000_000, wall_ns + 3000);
    wait_cycles(2500);
    if (rate_hits != 1) begin
      $display("ERROR: rate change not applied");
      errors++;
    end
    read_wall(wall_ns);
    arm_step({64'd7_777, 16'h8000}, wall_ns + 2000);
    wait_cycles(2000);
    check_snapshot();

    // PPS across a step back in time and a second one forward
    wait_cycles(PPS_PERIOD * 48 / 100 + 100);
    read_wall(wall_ns);
    arm_step(-{64'd15_000, 16'h0}, wall_ns + 500);
    wait_cycles(PPS_PERIOD * 48 / 100 + 100);
    read_wall(wall_ns);
    arm_step({64'd3_000, 16'h0}, wall_ns + 500);
    wait_cycles(PPS_PERIOD * 48 / 100 * 2);
    if (step_hits != 3 || pps_rises < 3) begin
      $display("ERROR: %0d steps applied, %0d PPS pulses", step_hits, pps_rises);
      errors++;
    end
    check_snapshot();

    // PPS input capture, twice
    pps_pulse();
    wait_cycles(50);
    pps_pulse();
    reg_read(16'h0EC, word);
    if (word != 2) begin
      $display("ERROR: CAP_COUNT %0d", word);
      errors++;
    end

    // port reset with a step armed far ahead and a barrier pending at the end
    read_wall(wall_ns);
    arm_step({64'd1_000, 16'h0}, wall_ns + 1_000_000);
    wait_cycles(50);
    @(posedge clk);
    #1ps;
    port_in_reset[1] = 1'b1;
    barrier_pending  = 1'b1;
    wait_cycles(20);
    #1ps;
    port_in_reset[1] = 1'b0;
    wait_cycles(30);
    if (syncs[1] != 1) begin
      $display("ERROR: SYNC sent while a barrier was pending");
      errors++;
    end
    #1ps;
    barrier_pending = 1'b0;
    expect_step[1]  = 1'b1;
    wait_cycles(100);
    if (syncs[1] != 2 || expect_step[1]) begin
      $display("ERROR: port 1 got %0d SYNC, step resent %0d", syncs[1], !expect_step[1]);
      errors++;
    end

    // a commit while port 1 is in reset
    @(posedge clk);
    #1ps;
    port_in_reset[1] = 1'b1;
    generation       = generation + 1'b1;
    commit           = '{valid: 1'b1, gen: generation, map_swap: 1'b0};
    commits_sent++;
    @(posedge clk);
    #1ps;
    commit = '0;
    wait_cycles(10);
    port_in_reset[1] = 1'b0;
    wait_cycles(200);
    if (syncs[1] != 3) begin
      $display("ERROR: port 1 got %0d SYNC", syncs[1]);
      errors++;
    end

    // A SYNC that leaves in the cycle in which a step or rate change is
    // armed, with no change of that kind armed before. The barrier holds the
    // SYNC of port 1 back and is released at every cycle offset around the
    // end of the ARM write, and port 1 must still get the change after its
    // SYNC. Each change applies before the next trial. Steps have a zero
    // amount and rate changes keep the increment, and the PPS search after
    // each step is not followed from here on.
    pps_check = 1'b0;
    pps_expect.delete();
    read_wall(wall_ns);
    arm_step('0, wall_ns + 300);
    wait (!model_step_armed);
    extra_steps++;
    for (int lag = 0; lag < 10; lag++) begin
      bit is_step;
      is_step = (lag % 2 == 0);
      @(posedge clk);
      #1ps;
      port_in_reset[1] = 1'b1;
      barrier_pending  = 1'b1;
      wait_cycles(10);
      #1ps;
      port_in_reset[1] = 1'b0;
      read_wall(wall_ns);
      if (is_step) begin
        set_step('0, wall_ns + 600);
        model_step_u                   = {wall_ns + 64'd600, 16'h0} - model_offset[model_epoch];
        model_step_epoch               = model_epoch + 1'b1;
        model_offset[model_step_epoch] = model_offset[model_epoch];
        for (int p = 0; p < NP; p++) expect_step[p] = 1'b1;
        extra_steps++;
      end else begin
        set_rate(model_incr, wall_ns + 600);
        model_rate_incr = model_incr;
        model_rate_u    = {wall_ns + 64'd600, 16'h0} - model_offset[model_epoch];
        for (int p = 0; p < NP; p++) expect_rate[p] = 1'b1;
        extra_rates++;
      end
      fork
        begin
          reg_write(is_step ? 16'h074 : 16'h050, 32'h1);
          if (is_step) model_step_armed = 1'b1;
          else model_rate_armed = 1'b1;
        end
        begin
          wait_cycles(lag / 2 + 2);
          #1ps;
          barrier_pending = 1'b0;
        end
      join
      wait_cycles(100);
      if (is_step ? (expect_step[0] || expect_step[1]) : (expect_rate[0] || expect_rate[1])) begin
        $display("ERROR: %s armed with SYNC %0d cycles after the write not sent to every port",
                 is_step ? "step" : "rate change", lag / 2 + 2);
        errors++;
      end
      wait (!model_step_armed && !model_rate_armed);
      wait_cycles(20);
    end

    // A step that falls due while a rate change is being armed, and a rate
    // change that falls due while a step is being armed, at every cycle
    // offset. Each must apply in the first cycle at or after its time, which
    // the per-cycle model checks. The steps have a zero amount, so both
    // epochs give the same U_apply to the change being armed.
    for (int lead = 0; lead < 10; lead++) begin
      read_wall(wall_ns);
      arm_step('0, wall_ns + 400);
      set_rate(model_incr, wall_ns + 1_000_000);
      wait_until_near(model_step_u, lead);
      model_rate_incr = model_incr;
      model_rate_u    = {wall_ns + 64'd1_000_000, 16'h0} - model_offset[model_epoch];
      for (int p = 0; p < NP; p++) expect_rate[p] = 1'b1;
      reg_write(16'h050, 32'h1);
      model_rate_armed = 1'b1;
      extra_rates++;
      extra_steps++;
      wait_cycles(60);

      read_wall(wall_ns);
      arm_rate(INCR_NOMINAL + 42'(1_000_000 * (lead % 3)), wall_ns + 400);
      set_step('0, wall_ns + 1_000_000);
      wait_until_near(model_rate_u, lead);
      model_step_u                   = {wall_ns + 64'd1_000_000, 16'h0} - model_offset[model_epoch];
      model_step_epoch               = model_epoch + 1'b1;
      model_offset[model_step_epoch] = model_offset[model_epoch];
      for (int p = 0; p < NP; p++) expect_step[p] = 1'b1;
      reg_write(16'h074, 32'h1);
      model_step_armed = 1'b1;
      extra_rates++;
      extra_steps++;
      wait_cycles(60);
    end
    if (step_hits != 3 + 1 + 5 + 10 || rate_hits != 1 + 5 + 10) begin
      $display("ERROR: %0d steps and %0d rate changes applied", step_hits, rate_hits);
      errors++;
    end

    // A rate change armed around the apply cycle of a step of 3,000 ns. The
    // ARM write is accepted in cycle accept_cycle, and U_apply must use the
    // epoch of the cycle after it, which the per-cycle model checks through
    // the cycle in which the new increment takes over.
    begin
      int accept_cycle;
      int used_new;
      int used_old;
      int hits_before;
      used_new    = 0;
      used_old    = 0;
      hits_before = rate_hits;
      for (int lead = 0; lead < 10; lead++) begin
        logic [       41:0] new_incr;
        logic [EPOCH_W-1:0] arm_epoch;
        new_incr = INCR_NOMINAL + 42'(1_000_000 * (lead % 2 + 1));
        read_wall(wall_ns);
        arm_step({64'd3_000, 16'h0}, wall_ns + 400);
        set_rate(new_incr, wall_ns + 9_000);
        wait_until_near(model_step_u, lead);
        @(posedge clk);
        #1ps;
        accept_cycle = cycle;
        reg_req = '{valid: 1'b1, write: 1'b1, addr: {BLK_TIME, 16'h050}, wdata: 32'h1};

        // The model follows in the cycle after the accept, ahead of TC_RATE
        @(negedge clk);
        @(negedge clk);
        arm_epoch = now.epoch;
        if (arm_epoch == model_step_epoch && now_hist[accept_cycle].epoch != arm_epoch) begin
          used_new++;
        end else if (arm_epoch != model_step_epoch) begin
          used_old++;
        end
        model_rate_incr  = new_incr;
        model_rate_u     = {wall_ns + 64'd9_000, 16'h0} - model_offset[arm_epoch];
        model_rate_armed = 1'b1;
        for (int p = 0; p < NP; p++) expect_rate[p] = 1'b1;
        do @(posedge clk); while (!reg_rsp.ready);
        #1ps;
        reg_req = '0;
        extra_rates++;
        extra_steps++;
        wait (!model_rate_armed);
        wait_cycles(20);
      end
      if (rate_hits - hits_before != 10 || used_new == 0 || used_old == 0) begin
        $display("ERROR: arming around a step: %0d rate changes, %0d new, %0d old",
                 rate_hits - hits_before, used_new, used_old);
        errors++;
      end
      $display("arming around a step: %0d writes with the step in the cycle after the accept",
               used_new);
      $display("arming around a step: %0d writes with the step later, in the old epoch", used_old);
    end

    // Re-arm guard. A step or rate change re-armed while its U_apply is at
    // most ARM_GUARD_NS ahead of now.u in the accept cycle is refused with
    // SLVERR and applies as first announced, which the per-cycle model
    // checks. The writes are accepted at cycle offsets around the boundary.
    begin
      localparam gsb_time_t GUARD_U = TIME_W'(ARM_GUARD_NS) << TIME_FRAC_W;
      int refused;
      int replaced;
      refused  = 0;
      replaced = 0;
      for (int trial = 0; trial < 12; trial++) begin
        bit               is_step;
        bit               error;
        bit               expect_refused;
        int               accept_cycle;
        int               lead;
        gsb_time_t        due_u;
        logic      [41:0] new_incr;
        is_step  = (trial % 2 == 0);
        lead     = int'(ARM_GUARD_NS * 480 / 1000) - 1 + trial / 2;
        new_incr = INCR_NOMINAL + 42'(500_000 * (trial % 3));
        read_wall(wall_ns);
        if (is_step) begin
          arm_step({64'd2_000, 16'h0}, wall_ns + 3_000);
          set_step({64'd700, 16'h0}, wall_ns + 6_000);
          due_u = model_step_u;
        end else begin
          arm_rate(new_incr, wall_ns + 3_000);
          set_rate(INCR_NOMINAL, wall_ns + 6_000);
          due_u = model_rate_u;
        end
        extra_steps += int'(is_step);
        extra_rates += int'(!is_step);
        wait_until_near(due_u, lead);
        @(posedge clk);
        #1ps;
        accept_cycle = cycle;
        reg_req = '{
            valid: 1'b1,
            write: 1'b1,
            addr: {BLK_TIME, is_step ? 16'h074 : 16'h050},
            wdata: 32'h1
        };
        // the model follows in the cycle after the accept
        @(negedge clk);
        @(negedge clk);
        expect_refused = (due_u - now_hist[accept_cycle].u <= GUARD_U)
                      || apply_guarded(is_step, now_hist[accept_cycle].u, '0);
        if (!expect_refused) begin
          if (is_step) begin
            model_step_u = {wall_ns + 64'd6_000, 16'h0} - model_offset[model_epoch];
            model_offset[model_step_epoch] = model_offset[model_epoch] + {64'd700, 16'h0};
            for (int p = 0; p < NP; p++) expect_step[p] = 1'b1;
            extra_steps++;
          end else begin
            model_rate_incr = INCR_NOMINAL;
            model_rate_u    = {wall_ns + 64'd6_000, 16'h0} - model_offset[model_epoch];
            for (int p = 0; p < NP; p++) expect_rate[p] = 1'b1;
            extra_rates++;
          end
        end
        do @(posedge clk); while (!reg_rsp.ready);
        error = reg_rsp.error;
        #1ps;
        reg_req = '0;
        if (error != expect_refused) begin
          $display("ERROR: %s re-armed %0d ns ahead answered error %0d, expected %0d",
                   is_step ? "step" : "rate change",
                   int'((due_u - now_hist[accept_cycle].u) >> TIME_FRAC_W), error, expect_refused);
          errors++;
        end
        $display("re-arm guard: %s %0d ns ahead, error %0d", is_step ? "step" : "rate change",
                 int'((due_u - now_hist[accept_cycle].u) >> TIME_FRAC_W), error);
        refused += int'(error);
        replaced += int'(!error);
        wait (!model_step_armed && !model_rate_armed);
        wait_cycles(20);
      end

      // An ARM write right after the response to the previous one waits for
      // the guard to settle and then replaces the change with itself
      read_wall(wall_ns);
      arm_step({64'd900, 16'h0}, wall_ns + 3_000);
      for (int p = 0; p < NP; p++) expect_step[p] = 1'b1;
      reg_write(16'h074, 32'h1);
      arm_rate(INCR_NOMINAL + 42'd700_000, wall_ns + 3_000);
      for (int p = 0; p < NP; p++) expect_rate[p] = 1'b1;
      reg_write(16'h050, 32'h1);
      extra_steps += 2;
      extra_rates += 2;
      wait (!model_step_armed && !model_rate_armed);
      wait_cycles(20);
      check_snapshot();

      if (refused < 4 || replaced < 4) begin
        $display("ERROR: re-arm guard: %0d refused, %0d replaced", refused, replaced);
        errors++;
      end
      $display("re-arm guard: %0d writes refused, %0d replaced", refused, replaced);
    end

    // Re-arm guard after an apply. An ARM write accepted less than
    // ARM_GUARD_NS after the now.u of the cycle in which the last change of
    // its kind applied is refused, and one accepted later is taken. The
    // writes are accepted at cycle offsets around that boundary.
    begin
      localparam gsb_time_t GUARD_U = TIME_W'(ARM_GUARD_NS) << TIME_FRAC_W;
      gsb_time_t per_cycle;
      int        refused;
      int        taken;
      refused = 0;
      taken   = 0;
      for (int trial = 0; trial < 12; trial++) begin
        bit        is_step;
        bit        error;
        bit        expect_refused;
        int        accept_cycle;
        int        hits_before;
        gsb_time_t target_u;
        gsb_time_t hit_u;
        is_step   = (trial % 2 == 0);
        per_cycle = TIME_W'(model_incr >> 24);
        read_wall(wall_ns);
        if (is_step) begin
          hits_before = step_hits;
          arm_step({64'd1_500, 16'h0}, wall_ns + 2_000);
          set_step({64'd800, 16'h0}, wall_ns + 8_000);
          extra_steps++;
          wait (step_hits != hits_before);
          hit_u = model_step_hit_u;
        end else begin
          hits_before = rate_hits;
          arm_rate(INCR_NOMINAL + 42'(400_000 * (trial % 3 + 1)), wall_ns + 2_000);
          set_rate(INCR_NOMINAL, wall_ns + 8_000);
          extra_rates++;
          wait (rate_hits != hits_before);
          hit_u = model_rate_hit_u;
        end

        // accept cycles from 3 before the boundary to 2 after it
        target_u = hit_u + GUARD_U + per_cycle * TIME_W'(trial / 2) - per_cycle * TIME_W'(4);
        do @(negedge clk); while (now.u + per_cycle < target_u);
        @(posedge clk);
        #1ps;
        accept_cycle = cycle;
        reg_req = '{
            valid: 1'b1,
            write: 1'b1,
            addr: {BLK_TIME, is_step ? 16'h074 : 16'h050},
            wdata: 32'h1
        };
        @(negedge clk);
        @(negedge clk);
        expect_refused = (now_hist[accept_cycle].u - hit_u < GUARD_U);
        if (!expect_refused) begin
          if (is_step) begin
            model_step_u                   = {wall_ns + 64'd8_000, 16'h0} - model_offset[model_epoch];
            model_step_epoch               = model_epoch + 1'b1;
            model_offset[model_step_epoch] = model_offset[model_epoch] + {64'd800, 16'h0};
            model_step_armed               = 1'b1;
            for (int p = 0; p < NP; p++) expect_step[p] = 1'b1;
            extra_steps++;
          end else begin
            model_rate_incr  = INCR_NOMINAL;
            model_rate_u     = {wall_ns + 64'd8_000, 16'h0} - model_offset[model_epoch];
            model_rate_armed = 1'b1;
            for (int p = 0; p < NP; p++) expect_rate[p] = 1'b1;
            extra_rates++;
          end
        end
        do @(posedge clk); while (!reg_rsp.ready);
        error = reg_rsp.error;
        #1ps;
        reg_req = '0;
        if (error != expect_refused) begin
          $display("ERROR: %s re-armed %0d ns after its apply answered error %0d, expected %0d",
                   is_step ? "step" : "rate change",
                   int'((now_hist[accept_cycle].u - hit_u) >> TIME_FRAC_W), error,
                   expect_refused);
          errors++;
        end
        $display("apply guard: %s %0d ns after its apply, error %0d",
                 is_step ? "step" : "rate change",
                 int'((now_hist[accept_cycle].u - hit_u) >> TIME_FRAC_W), error);
        refused += int'(error);
        taken += int'(!error);
        wait (!model_step_armed && !model_rate_armed);
        wait_cycles(20);
      end
      if (refused < 4 || taken < 4) begin
        $display("ERROR: apply guard: %0d refused, %0d taken", refused, taken);
        errors++;
      end
      $display("apply guard: %0d writes refused, %0d taken", refused, taken);
    end

    // With PPS_OUT_EN clear the pin stays low, while EVENT.PPS_OUT and the
    // time_event source still mark every whole second, one cycle ahead of
    // where the pulse would rise. No other event is due in this window.
    begin
      int          window;
      int          crossings;
      int          time_events;
      logic [63:0] now_wall;
      logic [63:0] prev_wall;
      window      = PPS_PERIOD * 5 / 4;
      crossings   = 0;
      time_events = 0;
      reg_write(16'h000, 32'h2);
      reg_write(16'h008, 32'hF);
      @(negedge clk);
      prev_wall = 64'((now.u + model_offset[now.epoch]) >> TIME_FRAC_W);
      for (int c = 0; c < window + PPS_LATENCY - 1; c++) begin
        @(negedge clk);
        now_wall = 64'((now.u + model_offset[now.epoch]) >> TIME_FRAC_W);
        if (c < window && now_wall / PPS_PERIOD != prev_wall / PPS_PERIOD) crossings++;
        prev_wall = now_wall;
        if (c >= PPS_LATENCY - 1 && irq_src.time_event) time_events++;
        if (pps_out) begin
          $display("ERROR: pps_out high at cycle %0d with PPS_OUT_EN clear", cycle);
          errors++;
        end
      end
      reg_read(16'h008, word);
      if (crossings == 0 || time_events != crossings || word != 32'h8) begin
        $display("ERROR: PPS_OUT_EN clear: %0d seconds, %0d time_event pulses, EVENT 0x%0h",
                 crossings, time_events, word);
        errors++;
      end
      $display("PPS_OUT_EN clear: %0d seconds, %0d time_event pulses, pps_out low", crossings,
               time_events);
      reg_write(16'h000, 32'h3);
    end

    for (int p = 0; p < NP; p++) begin
      if (commit_expect[p].size() != 0) begin
        $display("ERROR: port %0d missed %0d COMMIT", p, commit_expect[p].size());
        errors++;
      end
      if (gap_count[p] < 500) begin
        $display("ERROR: port %0d only %0d undisturbed sample intervals", p, gap_count[p]);
        errors++;
      end
      $display("port %0d: %0d samples, %0d SYNC, %0d COMMIT, %0d STEP, %0d RATE", p, samples[p],
               syncs[p], commits_seen[p], steps_seen[p], rates_seen[p]);
    end
    if (commits_seen[0] != commits_sent || steps_seen[0] != 4 + extra_steps
        || rates_seen[0] != 1 + extra_rates) begin
      $display("ERROR: port 0 message counts");
      errors++;
    end
    $display("%0d cycles, %0d PPS pulses, %0d steps, %0d rate changes", cycle, pps_rises,
             step_hits, rate_hits);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  // watchdog
  initial begin
    wait (cycle == MAX_CYCLES - 1);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
