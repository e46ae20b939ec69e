// ============================================================================
// tb_time_replica.sv : port replicas locked to the time base
// ============================================================================

module tb_time_replica;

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
  localparam longint PORT_PERIOD_FS = 2560000;
  localparam real LOCK_LIMIT_NS = 60000.0;  // lock within 60 us of a reset
  localparam real ERROR_LIMIT_PS = 250.0;  // timestamp error while locked
  localparam real END_NS = 540000.0;
  localparam logic [INCR_FRAC_W+1:0] INCR_NOMINAL = 42'h215_5555_5555;

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------
  int     ppm               [NP];
  longint port_period_fs    [NP];
  logic   clk_core = 1'b0;
  logic   rst_core_n = 1'b1;
  logic   clk_port          [NP];
  logic   rst_port_n        [NP];
  int     errors = 0;

  initial begin
    ppm[0] = 100;
    ppm[1] = -100;
    void'($value$plusargs("PPM_A=%d", ppm[0]));
    void'($value$plusargs("PPM_B=%d", ppm[1]));
    for (int p = 0; p < NP; p++) begin
      port_period_fs[p] =
          longint'($floor(real'(PORT_PERIOD_FS) / (1.0 + real'(ppm[p]) * 1.0e-6) + 0.5));
      $display("port %0d: %0d ppm, period %0d fs", p, ppm[p], port_period_fs[p]);
    end
  end

  initial begin
    forever begin
      #(1fs * (CORE_PERIOD_FS / 2)) clk_core = 1'b1;
      #(1fs * (CORE_PERIOD_FS - CORE_PERIOD_FS / 2)) clk_core = 1'b0;
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_clock
    initial begin
      clk_port[p]   = 1'b0;
      rst_port_n[p] = 1'b1;
      #(1ps * (317 + 611 * p));
      forever begin
        #(1fs * (port_period_fs[p] / 2)) clk_port[p] = 1'b1;
        #(1fs * (port_period_fs[p] - port_period_fs[p] / 2)) clk_port[p] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  gsb_reg_req_t             reg_req;
  gsb_reg_rsp_t             reg_rsp;
  gsb_commit_t              commit;
  logic         [   NP-1:0] port_in_reset;
  logic                     tc_valid         [NP];
  gsb_tc_msg_t              tc_msg           [NP];
  logic                     tc_ready         [NP];
  logic         [   NP-1:0] port_unsynced;
  gsb_ts_t                  core_now;
  logic                     pps_out;
  gsb_irq_src_t             irq_src;

  logic                     fifo_full        [NP];
  logic                     rep_valid        [NP];
  gsb_tc_msg_t              rep_msg          [NP];
  logic                     rep_ready        [NP];
  logic                     rep_pop          [NP];
  logic                     commit_pending   [NP];
  gsb_time_t                commit_time      [NP];
  gsb_ts_t                  rep_now          [NP];
  logic                     rep_synced       [NP];
  logic         [     15:0] rep_lock_error   [NP];
  logic         [      2:0] in_reset_sync_q  [NP];

  // Two commits 3 cycles apart every 4,000 core cycles, so COMMIT messages
  // share the channel and the second one waits at the FIFO head.
  logic         [GEN_W-1:0] generation = '0;
  int                       commit_timer = 0;

  always @(posedge clk_core) begin
    #1ps;
    commit = '0;
    if (!rst_core_n) begin
      commit_timer = 0;
      generation   = '0;
    end else begin
      commit_timer++;
      if (commit_timer == 4000 || commit_timer == 4003) begin
        generation = generation + 1'b1;
        commit     = '{valid: 1'b1, gen: generation, map_swap: 1'b0};
      end
      if (commit_timer == 4003) commit_timer = 0;
    end
  end

  gsb_time_base #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_time_base (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit         (commit),
      .generation     (generation),
      .barrier_pending(1'b0),
      .port_in_reset  (port_in_reset),
      .tc_valid       (tc_valid),
      .tc_msg         (tc_msg),
      .tc_ready       (tc_ready),
      .port_unsynced  (port_unsynced),
      .now            (core_now),
      .pps_in         (1'b0),
      .pps_out        (pps_out),
      .irq_src        (irq_src)
  );

  for (genvar p = 0; p < NP; p++) begin : g_port
    gsb_async_fifo #(
        .T    (gsb_tc_msg_t),
        .DEPTH(CFG.tc_fifo_depth)
    ) u_fifo (
        .wclk    (clk_core),
        .wrst_n  (rst_core_n),
        .push    (tc_valid[p]),
        .wdata   (tc_msg[p]),
        .full    (fifo_full[p]),
        .wr_free (),
        .rclk    (clk_port[p]),
        .rrst_n  (rst_port_n[p]),
        .pop     (rep_pop[p]),
        .valid   (rep_valid[p]),
        .rdata   (rep_msg[p]),
        .rd_count()
    );

    assign tc_ready[p] = !fifo_full[p];

    gsb_time_replica #(
        .CFG(CFG)
    ) u_replica (
        .clk       (clk_port[p]),
        .rst_n     (rst_port_n[p]),
        .tc_valid  (rep_pop[p]),
        .tc_msg    (rep_msg[p]),
        .tc_ready  (rep_ready[p]),
        .now       (rep_now[p]),
        .synced    (rep_synced[p]),
        .lock_error(rep_lock_error[p])
    );

    // The port holds a COMMIT at the FIFO head while the T_c of the previous
    // one has not been reached, as the port front end does.
    always_ff @(posedge clk_port[p] or negedge rst_port_n[p]) begin
      if (!rst_port_n[p]) begin
        commit_pending[p] <= 1'b0;
        commit_time[p]    <= '0;
      end else if (rep_pop[p] && rep_msg[p].kind == TC_COMMIT) begin
        commit_pending[p] <= 1'b1;
        commit_time[p]    <= rep_msg[p].u;
      end else if (rep_now[p].u >= commit_time[p]) begin
        commit_pending[p] <= 1'b0;
      end
    end

    assign rep_pop[p] = rep_valid[p] && (rep_msg[p].kind != TC_COMMIT || !commit_pending[p]);

    // port_in_reset as the port would report it: the port reset seen in
    // the core domain, held until the FIFO write side is open again
    always_ff @(posedge clk_core) begin
      in_reset_sync_q[p] <= {in_reset_sync_q[p][1:0], !rst_port_n[p]};
      port_in_reset[p]   <= in_reset_sync_q[p][2] || fifo_full[p];
    end
  end

  int commits_received[NP];
  int samples_received[NP];

  for (genvar p = 0; p < NP; p++) begin : g_count
    initial begin
      commits_received[p] = 0;
      samples_received[p] = 0;
    end

    always @(posedge clk_port[p]) begin
      if (rst_port_n[p] && rep_pop[p]) begin
        if (rep_msg[p].kind == TC_COMMIT) commits_received[p]++;
        if (rep_msg[p].kind == TC_SAMPLE) samples_received[p]++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task automatic reg_write(input logic [15:0] offset, input logic [31:0] data);
    @(posedge clk_core);
    #1ps;
    reg_req = '{valid: 1'b1, write: 1'b1, addr: {BLK_TIME, offset}, wdata: data};
    do @(posedge clk_core); while (!reg_rsp.ready);
    if (reg_rsp.error) begin
      $display("ERROR: write 0x%0h answered with error", offset);
      errors++;
    end
    #1ps;
    reg_req = '0;
  endtask

  task automatic reg_write_result(input logic [15:0] offset, input logic [31:0] data,
                                  output bit error);
    @(posedge clk_core);
    #1ps;
    reg_req = '{valid: 1'b1, write: 1'b1, addr: {BLK_TIME, offset}, wdata: data};
    do @(posedge clk_core); while (!reg_rsp.ready);
    error = reg_rsp.error;
    #1ps;
    reg_req = '0;
  endtask

  task automatic reg_read(input logic [15:0] offset, output logic [31:0] data);
    @(posedge clk_core);
    #1ps;
    reg_req = '{valid: 1'b1, write: 1'b0, addr: {BLK_TIME, offset}, wdata: '0};
    do @(posedge clk_core); while (!reg_rsp.ready);
    data = reg_rsp.rdata;
    #1ps;
    reg_req = '0;
  endtask

  // --------------------------------------------------------------------------
  // Error measurement
  // --------------------------------------------------------------------------
  // Core U is recorded with the time of the edge that starts each cycle. The
  // replica U of a port cycle is compared with core U interpolated to the
  // port edge that starts that cycle.
  function automatic real magnitude(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic real to_ns(gsb_time_t u);
    return real'(u[TIME_W-1:TIME_FRAC_W]) + real'(u[TIME_FRAC_W-1:0]) / 65536.0;
  endfunction

  real    core_edge_ns       [ 2];
  real    core_u_ns          [ 2];
  bit     measuring = 1'b0;
  real    max_error_ps       [NP];
  real    last_error_ps      [NP];
  real    last_error_at      [NP];
  real    max_pair_ps = 0.0;
  real    locked_at_ns       [NP];
  real    reset_at_ns        [NP];
  longint locked_cycles      [NP];
  bit     was_locked         [NP];
  int     trace_fd = 0;
  bit     unlock_seen = 1'b0;
  bit     timing_lock        [NP];
  real    rep_error_ns       [NP];

  always @(negedge rep_now[0].locked) unlock_seen = 1'b1;

  initial begin
    string trace_name;
    if ($value$plusargs("TRACE=%s", trace_name)) trace_fd = $fopen(trace_name, "w");
  end

  always @(negedge clk_core) begin
    core_edge_ns[0] = core_edge_ns[1];
    core_u_ns[0]    = core_u_ns[1];
    core_edge_ns[1] = $realtime / 1000.0 - real'(CORE_PERIOD_FS - CORE_PERIOD_FS / 2) / 1.0e6;
    core_u_ns[1]    = to_ns(core_now.u);
  end

  for (genvar p = 0; p < NP; p++) begin : g_measure
    always @(negedge clk_port[p]) begin
      real edge_ns;
      real slope;
      real core_at;
      real error_ps;
      edge_ns  = $realtime / 1000.0 - real'(port_period_fs[p] - port_period_fs[p] / 2) / 1.0e6;
      slope    = (core_u_ns[1] - core_u_ns[0]) / (core_edge_ns[1] - core_edge_ns[0]);
      core_at  = core_u_ns[1] + (edge_ns - core_edge_ns[1]) * slope;
      error_ps = (to_ns(rep_now[p].u) - core_at) * 1000.0;
      rep_error_ns[p] = error_ps / 1000.0;

      if (trace_fd != 0)
        $fdisplay(trace_fd, "%0d %.3f %.1f %0d", p, edge_ns, error_ps, rep_now[p].locked);
      if (measuring && rep_now[p].locked) begin
        if (!was_locked[p] && timing_lock[p]) begin
          timing_lock[p]  = 1'b0;
          locked_at_ns[p] = edge_ns;
          $display("port %0d locked %.1f us after its reset, error %.1f ps", p,
                   (edge_ns - reset_at_ns[p]) / 1000.0, error_ps);
          if (edge_ns - reset_at_ns[p] > LOCK_LIMIT_NS) begin
            $display("ERROR: port %0d lock took longer than %.0f ns", p, LOCK_LIMIT_NS);
            errors++;
          end
        end
        locked_cycles[p]++;
        if (magnitude(error_ps) > max_error_ps[p]) max_error_ps[p] = magnitude(error_ps);
        last_error_ps[p] = error_ps;
        last_error_at[p] = edge_ns;
        if (last_error_at[1-p] > edge_ns - 3.0 && magnitude(
                error_ps - last_error_ps[1-p]
            ) > max_pair_ps) begin
          max_pair_ps = magnitude(error_ps - last_error_ps[1-p]);
        end
      end
      was_locked[p] = measuring && rep_now[p].locked;
    end
  end

  // --------------------------------------------------------------------------
  // Step epoch check
  // --------------------------------------------------------------------------
  // Every replica and the core switch epoch in the first cycle whose own U
  // reaches U_apply.
  gsb_time_t               step_apply_u = '1;
  logic      [EPOCH_W-1:0] step_new_epoch = '0;
  bit                      step_checking = 1'b0;
  int                      step_switches = 0;
  gsb_time_t               prev_rep_u           [NP];

  for (genvar p = 0; p < NP; p++) begin : g_step_check
    always @(negedge clk_port[p]) begin
      if (step_checking && rep_now[p].locked && rst_port_n[p]) begin
        if ((rep_now[p].u >= step_apply_u) != (rep_now[p].epoch == step_new_epoch)) begin
          $display("ERROR: port %0d epoch %0d at U %.3f, step at %.3f", p, rep_now[p].epoch, to_ns(
                   rep_now[p].u), to_ns(step_apply_u));
          errors++;
        end
        if (rep_now[p].u >= step_apply_u && prev_rep_u[p] < step_apply_u) step_switches++;
      end
      prev_rep_u[p] = rep_now[p].u;
    end
  end

  always @(negedge clk_core) begin
    if (step_checking && ((core_now.u >= step_apply_u) != (core_now.epoch == step_new_epoch))) begin
      $display("ERROR: core epoch %0d at U %.3f, step at %.3f", core_now.epoch, to_ns(core_now.u),
               to_ns(step_apply_u));
      errors++;
    end
  end

  // U_apply of the last TC_STEP written into the FIFO of port 0
  gsb_time_t announced_step_u = '0;
  int        steps_announced = 0;

  always @(posedge clk_core) begin
    if (rst_core_n && tc_valid[0] && tc_ready[0] && tc_msg[0].kind == TC_STEP) begin
      announced_step_u = tc_msg[0].u;
      steps_announced++;
    end
  end

  // U_apply of every step and rate change that the core replaced while it
  // was armed. No replica may apply one of them, before or after the
  // replacement.
  gsb_time_t replaced_step_u  [ $];
  gsb_time_t replaced_rate_u  [ $];
  int        replica_step_hits[NP];
  int        replica_rate_hits[NP];
  gsb_time_t replica_step_u   [NP];
  gsb_time_t replica_rate_u   [NP];

  function automatic bit listed(ref gsb_time_t list[$], input gsb_time_t u);
    foreach (list[i]) if (list[i] == u) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      replaced_step_u.delete();
      replaced_rate_u.delete();
    end else begin
      if (u_time_base.step_announce && u_time_base.step_armed_q
          && u_time_base.u_adjust.arm_time != u_time_base.step_time_q) begin
        replaced_step_u.push_back(u_time_base.step_time_q);
        for (int p = 0; p < NP; p++) begin
          if (replica_step_u[p] == u_time_base.step_time_q) begin
            $display("ERROR: port %0d had applied the step of U %.3f that the core replaced", p,
                     to_ns(u_time_base.step_time_q));
            errors++;
          end
        end
      end
      if (u_time_base.rate_announce && u_time_base.rate_armed_q
          && u_time_base.u_adjust.arm_time != u_time_base.rate_time_q) begin
        replaced_rate_u.push_back(u_time_base.rate_time_q);
        for (int p = 0; p < NP; p++) begin
          if (replica_rate_u[p] == u_time_base.rate_time_q) begin
            $display("ERROR: port %0d had applied the rate change of U %.3f that the core replaced",
                     p, to_ns(u_time_base.rate_time_q));
            errors++;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_replaced
    initial begin
      replica_step_hits[p] = 0;
      replica_rate_hits[p] = 0;
      replica_step_u[p]    = '1;
      replica_rate_u[p]    = '1;
    end

    always @(posedge clk_port[p]) begin
      if (rst_port_n[p] && g_port[p].u_replica.step_hit) begin
        replica_step_hits[p]++;
        replica_step_u[p] = g_port[p].u_replica.step_time_q;
        if (listed(replaced_step_u, g_port[p].u_replica.step_time_q)) begin
          $display("ERROR: port %0d applied the replaced step of U %.3f", p, to_ns(
                   g_port[p].u_replica.step_time_q));
          errors++;
        end
      end
      if (rst_port_n[p] && g_port[p].u_replica.rate_hit) begin
        replica_rate_hits[p]++;
        replica_rate_u[p] = g_port[p].u_replica.rate_time_q;
        if (listed(replaced_rate_u, g_port[p].u_replica.rate_time_q)) begin
          $display("ERROR: port %0d applied the replaced rate change of U %.3f", p, to_ns(
                   g_port[p].u_replica.rate_time_q));
          errors++;
        end
      end
    end
  end

  // U_apply of the last step and rate change that the core applied while a
  // port was synced and out of reset. That replica must apply each of them
  // within 2 us of U, which covers its largest lag and the channel delay.
  // Changes of one kind apply at least ARM_GUARD_NS apart, so one slot per
  // kind is enough.
  localparam gsb_time_t APPLY_LIMIT_U = TIME_W'(2_000) << TIME_FRAC_W;

  int        step_count = 0;
  gsb_time_t core_step_hit_u = '0;
  gsb_time_t core_rate_hit_u = '0;
  bit        core_step_applied = 1'b0;
  bit        core_rate_applied = 1'b0;
  bit        owed_step        [NP];
  bit        owed_rate        [NP];
  gsb_time_t owed_step_u      [NP];
  gsb_time_t owed_rate_u      [NP];
  int        owed_checked = 0;

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      core_step_applied = 1'b0;
      core_rate_applied = 1'b0;
      for (int p = 0; p < NP; p++) begin
        owed_step[p] = 1'b0;
        owed_rate[p] = 1'b0;
      end
    end else begin
      for (int p = 0; p < NP; p++) begin
        if (owed_step[p] && (u_time_base.step_hit || core_now.u - owed_step_u[p] > APPLY_LIMIT_U))
        begin
          $display("ERROR: port %0d never applied the step of U %.3f that the core applied %s", p,
                   to_ns(owed_step_u[p]), $sformatf("(last %.3f)", to_ns(replica_step_u[p])));
          errors++;
          owed_step[p] = 1'b0;
        end
        if (owed_rate[p] && (u_time_base.rate_hit || core_now.u - owed_rate_u[p] > APPLY_LIMIT_U))
        begin
          $display("ERROR: port %0d never applied the rate change of U %.3f that the core applied %s",
                   p, to_ns(owed_rate_u[p]), $sformatf("(last %.3f)", to_ns(replica_rate_u[p])));
          errors++;
          owed_rate[p] = 1'b0;
        end
      end
      if (u_time_base.step_hit) begin
        step_count++;
        core_step_applied = 1'b1;
        core_step_hit_u   = core_now.u;
        for (int p = 0; p < NP; p++) begin
          if (rst_port_n[p] && !port_in_reset[p] && rep_synced[p]
              && replica_step_u[p] != u_time_base.step_time_q) begin
            owed_step[p]   = 1'b1;
            owed_step_u[p] = u_time_base.step_time_q;
          end
        end
      end
      if (u_time_base.rate_hit) begin
        core_rate_applied = 1'b1;
        core_rate_hit_u   = core_now.u;
        for (int p = 0; p < NP; p++) begin
          if (rst_port_n[p] && !port_in_reset[p] && rep_synced[p]
              && replica_rate_u[p] != u_time_base.rate_time_q) begin
            owed_rate[p]   = 1'b1;
            owed_rate_u[p] = u_time_base.rate_time_q;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_owed
    always @(posedge clk_port[p]) begin
      if (!rst_port_n[p]) begin
        owed_step[p] = 1'b0;
        owed_rate[p] = 1'b0;
      end else begin
        if (g_port[p].u_replica.step_hit && owed_step[p]
            && owed_step_u[p] == g_port[p].u_replica.step_time_q) begin
          owed_step[p] = 1'b0;
          owed_checked++;
        end
        if (g_port[p].u_replica.rate_hit && owed_rate[p]
            && owed_rate_u[p] == g_port[p].u_replica.rate_time_q) begin
          owed_rate[p] = 1'b0;
          owed_checked++;
        end
      end
    end
  end

  // Replicas in the new epoch while the core is still in the old one
  bit        early_checking = 1'b0;
  gsb_time_t early_core_u = '0;
  bit        early_epoch_seen      [NP];

  for (genvar p = 0; p < NP; p++) begin : g_early
    always @(negedge clk_port[p]) begin
      if (early_checking && rep_now[p].epoch == step_new_epoch && rep_now[p].u < early_core_u) begin
        early_epoch_seen[p] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic wait_ns(input real ns);
    #(ns * 1000.0 * 1ps);
  endtask

  task automatic reset_port(input int p);
    $display("%.1f us: port %0d reset", $realtime / 1.0e6, p);
    rst_port_n[p] = 1'b0;
    wait_ns(200.0);
    @(negedge clk_port[p]);
    rst_port_n[p]  = 1'b1;
    reset_at_ns[p] = $realtime / 1000.0;
    timing_lock[p] = 1'b1;
  endtask

  task automatic program_step(input logic [31:0] delta_ns, input logic [63:0] wall_ns);
    reg_write(16'h060, 32'h0);
    reg_write(16'h064, delta_ns);
    reg_write(16'h068, 32'd0);
    reg_write(16'h06C, wall_ns[31:0]);
    reg_write(16'h070, wall_ns[63:32]);
  endtask

  // An ARM write of a kind is refused until ARM_GUARD_NS after its last
  // apply in the core. Sequences that plan a change wait that out first.
  task automatic read_wall(output logic [63:0] wall_ns);
    logic [31:0] word;
    while ((core_step_applied && to_ns(core_now.u) < to_ns(core_step_hit_u) + ARM_GUARD_NS + 100.0)
        || (core_rate_applied && to_ns(core_now.u) < to_ns(core_rate_hit_u) + ARM_GUARD_NS + 100.0))
      @(negedge clk_core);
    reg_read(16'h010, word);
    reg_read(16'h024, wall_ns[63:32]);
    reg_read(16'h020, wall_ns[31:0]);
  endtask

  // Arm a step at wall_ns + 5 us, then re-arm it 3 us later than that, with
  // the ARM write lead_ns ahead of the first apply time in U. A re-arm that
  // is refused leaves the first step armed.
  task automatic rearm_step(input real lead_ns, output gsb_time_t first_u,
                            output gsb_time_t second_u, output bit refused);
    logic [63:0] wall_ns;
    int          announced;
    read_wall(wall_ns);
    announced = steps_announced;
    program_step(32'd2_000, wall_ns + 5_000);
    reg_write(16'h074, 32'h1);
    wait (steps_announced == announced + 1);
    first_u = announced_step_u;
    if (early_checking) begin
      early_core_u  = first_u;
      step_apply_u  = first_u;
      step_switches = 0;
      step_checking = 1'b1;
    end
    program_step(32'd500, wall_ns + 8_000);
    second_u = first_u + {64'd3_000, 16'h0};
    while (to_ns(core_now.u) + lead_ns < to_ns(first_u)) @(negedge clk_core);
    reg_write_result(16'h074, 32'h1, refused);
    if (!refused) begin
      wait (steps_announced == announced + 2);
      if (announced_step_u != second_u) begin
        $display("ERROR: re-armed step at U %.3f, expected %.3f", to_ns(announced_step_u), to_ns(
                 second_u));
        errors++;
      end
    end else begin
      wait_ns(50.0);
      if (steps_announced != announced + 1) begin
        $display("ERROR: refused re-arm sent a TC_STEP");
        errors++;
      end
    end
  endtask

  // A re-arm of a step refused lead_ns ahead: the first step applies at its
  // own time in the core and in every replica, and no replica is early. The
  // checks start once the first step is announced.
  task automatic refused_rearm(input real lead_ns);
    gsb_time_t first_u;
    gsb_time_t second_u;
    bit        refused;
    step_checking  = 1'b0;
    step_new_epoch = step_new_epoch + 1'b1;
    for (int p = 0; p < NP; p++) early_epoch_seen[p] = 1'b0;
    early_core_u   = '1;
    early_checking = 1'b1;
    rearm_step(lead_ns, first_u, second_u, refused);
    while (to_ns(core_now.u) < to_ns(first_u) + 100.0) @(negedge clk_core);
    wait_ns(100.0);
    early_checking = 1'b0;
    if (!refused || step_switches != NP || core_now.epoch != step_new_epoch) begin
      $display("ERROR: step re-armed %.1f ns ahead: refused %0d, %0d replicas switched, epoch %0d",
               lead_ns, refused, step_switches, core_now.epoch);
      errors++;
    end
    for (int p = 0; p < NP; p++) begin
      if (early_epoch_seen[p]) begin
        $display("ERROR: step re-armed %.1f ns ahead: port %0d entered the epoch early", lead_ns,
                 p);
        errors++;
      end
    end
    $display("%.1f us: step re-armed %.1f ns ahead refused %0d, applied at the first time",
             $realtime / 1.0e6, lead_ns, refused);
  endtask

  // A rate change re-armed lead_ns ahead of its first apply time. A refused
  // one applies at its first time in the core and in every replica.
  task automatic rearm_rate(input real lead_ns, input bit expect_refused);
    logic      [63:0] wall_ns;
    logic      [63:0] incr_old;
    logic      [31:0] word;
    gsb_time_t        first_u;
    bit               refused;
    int               hits_before[NP];
    incr_old = 64'(u_time_base.incr_q);
    for (int p = 0; p < NP; p++) hits_before[p] = replica_rate_hits[p];
    read_wall(wall_ns);
    reg_write(16'h040, incr_old[31:0] + 32'd2_000);
    reg_write(16'h044, incr_old[63:32]);
    reg_write(16'h048, wall_ns[31:0] + 32'd5_000);
    reg_write(16'h04C, wall_ns[63:32]);
    reg_write(16'h050, 32'h1);
    first_u = u_time_base.rate_time_q;
    reg_write(16'h040, incr_old[31:0]);
    reg_write(16'h048, wall_ns[31:0] + 32'd8_000);
    while (to_ns(core_now.u) + lead_ns < to_ns(first_u)) @(negedge clk_core);
    reg_write_result(16'h050, 32'h1, refused);
    while (to_ns(core_now.u) < to_ns(first_u) + 3_100.0) @(negedge clk_core);
    wait_ns(200.0);
    reg_read(16'h030, word);
    for (int p = 0; p < NP; p++) begin
      if (replica_rate_hits[p] != hits_before[p] + 1) begin
        $display("ERROR: rate re-armed %.1f ns ahead: port %0d applied %0d rate changes", lead_ns,
                 p, replica_rate_hits[p] - hits_before[p]);
        errors++;
      end
    end
    if (refused != expect_refused || word != (refused ? incr_old[31:0] + 32'd2_000 : incr_old[31:0]))
    begin
      $display("ERROR: rate re-armed %.1f ns ahead: refused %0d, INCR_LO 0x%0h", lead_ns, refused,
               word);
      errors++;
    end
    $display("%.1f us: rate change re-armed %.1f ns ahead refused %0d", $realtime / 1.0e6, lead_ns,
             refused);
  endtask

  // A step re-armed lag_ns after its first apply in the core, while the
  // replica of port 0 is held behind the core. The replica increment is
  // forced to zero for 80 port cycles from 60 ns before the first apply, so
  // the replica falls about 180 ns behind and is still short of the first
  // U_apply when a re-arm inside the guard would reach it. Every replica must
  // apply every step that the core applies.
  real behind_ns;

  task automatic behind_rearm(input real lag_ns, input bit expect_refused);
    logic [63:0] wall_ns;
    gsb_time_t   first_u;
    bit          refused;
    int          announced;
    int          core_hits;
    int          replica_hits[NP];
    real         relock_at_ns;
    step_checking = 1'b0;
    measuring     = 1'b0;
    read_wall(wall_ns);
    announced = steps_announced;
    core_hits = step_count;
    for (int p = 0; p < NP; p++) replica_hits[p] = replica_step_hits[p];
    program_step(32'd1_000, wall_ns + 5_000);
    reg_write(16'h074, 32'h1);
    wait (steps_announced == announced + 1);
    first_u = announced_step_u;
    program_step(32'd700, wall_ns + 9_000);

    while (to_ns(core_now.u) + 60.0 < to_ns(first_u)) @(negedge clk_core);
    @(negedge clk_port[0]);
    force g_port[0].u_replica.incr_q = '0;
    fork
      begin
        repeat (80) @(negedge clk_port[0]);
        behind_ns = rep_error_ns[0];
        release g_port[0].u_replica.incr_q;
      end
    join_none
    while (to_ns(core_now.u) < to_ns(first_u) + lag_ns) @(negedge clk_core);
    reg_write_result(16'h074, 32'h1, refused);
    while (to_ns(core_now.u) < to_ns(first_u) + 6_000.0) @(negedge clk_core);
    step_new_epoch = step_new_epoch + (refused ? 2'd1 : 2'd2);

    if (refused != expect_refused || behind_ns > -100.0
        || step_count - core_hits != (refused ? 1 : 2) || core_now.epoch != step_new_epoch) begin
      $display("ERROR: step re-armed %.1f ns after its apply: refused %0d, port 0 %.1f ns %s",
               lag_ns, refused, -behind_ns, $sformatf(
               "behind, %0d core steps, epoch %0d", step_count - core_hits, core_now.epoch));
      errors++;
    end
    for (int p = 0; p < NP; p++) begin
      if (replica_step_hits[p] - replica_hits[p] != step_count - core_hits
          || rep_now[p].epoch != step_new_epoch) begin
        $display("ERROR: step re-armed %.1f ns after its apply: port %0d applied %0d steps, %s",
                 lag_ns, p, replica_step_hits[p] - replica_hits[p], $sformatf(
                 "epoch %0d", rep_now[p].epoch));
        errors++;
      end
    end
    $display("%.1f us: step re-armed %.1f ns after its apply with port 0 %.1f ns behind, %s",
             $realtime / 1.0e6, lag_ns, -behind_ns, $sformatf(
             "refused %0d, %0d steps applied", refused, step_count - core_hits));

    // relock before the error is measured again
    relock_at_ns = $realtime / 1000.0 + LOCK_LIMIT_NS;
    while (!rep_now[0].locked && $realtime / 1000.0 < relock_at_ns) @(negedge clk_core);
    if (!rep_now[0].locked) begin
      $display("ERROR: port 0 not locked again after it was held behind");
      errors++;
    end
    wait_ns(2000.0);
    measuring = 1'b1;
  endtask

  initial begin
    logic [31:0] word;
    logic [63:0] wall_ns;
    logic [63:0] incr_new;
    real         u_ns;

    reg_req = '0;
    for (int p = 0; p < NP; p++) begin
      max_error_ps[p]  = 0.0;
      last_error_at[p] = -1.0e9;
      locked_cycles[p] = 0;
      was_locked[p]    = 1'b0;
    end

    // resets
    #2ps;
    rst_core_n = 1'b0;
    for (int p = 0; p < NP; p++) rst_port_n[p] = 1'b0;
    wait_ns(50.0);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    for (int p = 0; p < NP; p++) begin
      @(negedge clk_port[p]);
      rst_port_n[p]  = 1'b1;
      reset_at_ns[p] = $realtime / 1000.0;
      timing_lock[p] = 1'b1;
    end
    measuring = 1'b1;

    // lock
    wait_ns(70000.0);
    for (int p = 0; p < NP; p++) begin
      if (!rep_now[p].locked || !rep_synced[p]) begin
        $display("ERROR: port %0d not locked after reset", p);
        errors++;
      end
    end

    // rate change to +50 ppm, 5 us ahead
    incr_new = 64'(INCR_NOMINAL) + 64'(INCR_NOMINAL) / 20000;
    reg_read(16'h010, word);
    reg_read(16'h024, wall_ns[63:32]);
    reg_read(16'h020, wall_ns[31:0]);
    wall_ns = wall_ns + 5000;
    reg_write(16'h040, incr_new[31:0]);
    reg_write(16'h044, incr_new[63:32]);
    reg_write(16'h048, wall_ns[31:0]);
    reg_write(16'h04C, wall_ns[63:32]);
    reg_write(16'h050, 32'h1);
    $display("%.1f us: rate change to +50 ppm armed at W %0d ns", $realtime / 1.0e6, wall_ns);
    wait_ns(60000.0);

    // step of +1 ms, 5 us ahead
    reg_read(16'h010, word);
    reg_read(16'h024, wall_ns[63:32]);
    reg_read(16'h020, wall_ns[31:0]);
    wall_ns = wall_ns + 5000;
    step_apply_u = {wall_ns, 16'h0};
    step_new_epoch = 2'd1;
    reg_write(16'h060, 32'h0000_8000);
    reg_write(16'h064, 32'd1_000_000);
    reg_write(16'h068, 32'd0);
    reg_write(16'h06C, wall_ns[31:0]);
    reg_write(16'h070, wall_ns[63:32]);
    step_checking = 1'b1;
    reg_write(16'h074, 32'h1);
    $display("%.1f us: step armed at W %0d ns", $realtime / 1.0e6, wall_ns);
    wait_ns(30000.0);
    if (step_switches != NP) begin
      $display("ERROR: %0d replicas switched epoch, expected %0d", step_switches, NP);
      errors++;
    end

    // A step re-armed just outside the guard applies only at the new time,
    // in the core and in every replica.
    begin
      gsb_time_t first_u;
      gsb_time_t second_u;
      bit        refused;
      step_checking  = 1'b0;
      step_new_epoch = step_new_epoch + 1'b1;
      rearm_step(real'(ARM_GUARD_NS) + 30.0, first_u, second_u, refused);
      step_apply_u  = second_u;
      step_switches = 0;
      step_checking = 1'b1;
      while (to_ns(core_now.u) < to_ns(second_u) + 100.0) @(negedge clk_core);
      wait_ns(100.0);
      if (refused || step_switches != NP || core_now.epoch != step_new_epoch) begin
        $display("ERROR: step re-armed outside the guard: refused %0d, %0d replicas switched, %s",
                 refused, step_switches, $sformatf("core epoch %0d", core_now.epoch));
        errors++;
      end
      $display("%.1f us: step re-armed outside the guard applied at the new time only",
               $realtime / 1.0e6);
    end

    // Re-armed just inside the guard, and so late that the old time falls
    // in the arming cycles: both are refused.
    refused_rearm(real'(ARM_GUARD_NS) - 30.0);
    refused_rearm(3.5 * real'(CORE_PERIOD_FS) / 1.0e6);

    // The same for a rate change
    rearm_rate(real'(ARM_GUARD_NS) + 30.0, 1'b0);
    rearm_rate(real'(ARM_GUARD_NS) - 30.0, 1'b1);
    rearm_rate(3.5 * real'(CORE_PERIOD_FS) / 1.0e6, 1'b1);

    // Re-armed just inside and just outside the guard after an apply, with
    // one replica held behind the core
    behind_rearm(30.0, 1'b1);
    behind_rearm(real'(ARM_GUARD_NS) - 30.0, 1'b1);
    behind_rearm(real'(ARM_GUARD_NS) + 30.0, 1'b0);

    // port reset alone on port 1, relock through SYNC
    reset_port(1);
    wait_ns(1000.0);
    if (!rep_synced[1]) begin
      $display("ERROR: port 1 got no SYNC after its reset");
      errors++;
    end else if (rep_now[1].epoch != step_new_epoch) begin
      $display("ERROR: port 1 epoch %0d after SYNC, expected %0d", rep_now[1].epoch,
               step_new_epoch);
      errors++;
    end
    wait_ns(30000.0);

    // core reset alone: U restarts from zero and both replicas relock
    // The replicas cannot see the core reset until its SYNC arrives, so the
    // measurement pauses over the reset.
    $display("%.1f us: core reset", $realtime / 1.0e6);
    measuring     = 1'b0;
    step_checking = 1'b0;
    rst_core_n    = 1'b0;
    wait_ns(100.0);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    for (int p = 0; p < NP; p++) begin
      reset_at_ns[p] = $realtime / 1000.0;
      timing_lock[p] = 1'b1;
    end
    fork
      begin
        wait_ns(500.0);
        measuring = 1'b1;
      end
    join_none
    reg_read(16'h034, word);
    if (word != 32'h215) begin
      $display("ERROR: INCR_HI 0x%0h after core reset", word);
      errors++;
    end
    wait_ns(2000.0);
    for (int p = 0; p < NP; p++) begin
      if (rep_now[p].epoch != 2'd0 || to_ns(rep_now[p].u) > 10000.0) begin
        $display("ERROR: port %0d not following the core reset", p);
        errors++;
      end
    end

    // A 3,000 ppm frequency jump on port 0 for 15 us must break lock, and
    // the replica must lock again. The error is not measured over it.
    wait_ns(40000.0);
    if (!rep_now[0].locked) begin
      $display("ERROR: port 0 not locked before the frequency jump");
      errors++;
    end
    $display("%.1f us: port 0 clock jumps by 3000 ppm", $realtime / 1.0e6);
    measuring = 1'b0;
    unlock_seen = 1'b0;
    port_period_fs[0] =
        longint'($floor(real'(PORT_PERIOD_FS) / (1.0 + real'(ppm[0] + 3000) * 1.0e-6) + 0.5));
    wait_ns(15000.0);
    port_period_fs[0] =
        longint'($floor(real'(PORT_PERIOD_FS) / (1.0 + real'(ppm[0]) * 1.0e-6) + 0.5));
    wait_ns(45000.0);
    if (!unlock_seen || !rep_now[0].locked) begin
      $display("ERROR: port 0 lock lost %0d, locked again %0d", unlock_seen, rep_now[0].locked);
      errors++;
    end

    measuring = 1'b1;
    wait_ns(END_NS - $realtime / 1000.0);

    for (int p = 0; p < NP; p++) begin
      if (!rep_now[p].locked) begin
        $display("ERROR: port %0d not locked at the end", p);
        errors++;
      end
      if (locked_cycles[p] == 0) begin
        $display("ERROR: port %0d never measured while locked", p);
        errors++;
      end
      $display("port %0d (%0d ppm): max |error| while locked %.1f ps over %0d cycles", p, ppm[p],
               max_error_ps[p], locked_cycles[p]);
      if (max_error_ps[p] > ERROR_LIMIT_PS) begin
        $display("ERROR: port %0d error above %.0f ps", p, ERROR_LIMIT_PS);
        errors++;
      end
    end
    $display("max |error A - error B| while both locked %.1f ps", max_pair_ps);
    if (max_pair_ps > 2.0 * ERROR_LIMIT_PS) errors++;

    for (int p = 0; p < NP; p++) begin
      $display("port %0d: %0d COMMIT and %0d samples received", p, commits_received[p],
               samples_received[p]);
      if (commits_received[p] < 30) begin
        $display("ERROR: port %0d received too few COMMIT messages", p);
        errors++;
      end
    end
    $display("%0d replica applies matched to a change the core applied", owed_checked);
    // port 0 owes at least the four steps of the tests that hold it behind
    if (owed_checked < 4) begin
      $display("ERROR: only %0d replica applies matched", owed_checked);
      errors++;
    end
    u_ns = to_ns(core_now.u);
    $display("core U at end %.3f ns, replica lock_error %0d %0d (1/16 ns)", u_ns,
             rep_lock_error[0], rep_lock_error[1]);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  // watchdog
  initial begin
    #((END_NS + 50000.0) * 1000.0 * 1ps);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
