// ============================================================================
// gsb_tb_env.sv : top-level environment and host operations
// ============================================================================

class gsb_env;
  virtual gsb_ctl_if ctl;
  gsb_axil           bus;
  gsb_pcs            pcs                 [ NUM_PORTS_TB];
  int                num_ports;
  int                num_probe_streams;
  gsb_chan_monitor   mon;
  gsb_coverage       cov;
  gsb_templates      templates;
  real               port_period         [ NUM_PORTS_TB];

  // Settings as written and as committed
  gsb_settings       shadow;
  gsb_settings       active              [          256];
  int                generation;
  int                base_gen_of_run;
  int                hist_of_group       [NUM_GROUPS_TB];

  // Stimulus and its time windows
  gsb_frame          frames              [            $];
  window_t           gen_windows         [            $];
  realtime           commit_writes       [            $];
  step_t             steps               [            $];
  int                base_epoch;
  reset_window_t     reset_windows       [            $];
  int                next_number;

  // Results
  int                errors;
  int                overruns;
  int                dump_fd;
  real               latency_tol;
  real               worst_ts_error;
  real               worst_latency_error;

  // U against the testbench's own core clock, fixed by a PPS capture
  realtime           anchor_edge;
  real               anchor_u;
  bit                anchored;
  real               u_rate;
  int                pps_captures;

  // Correlator sweep position, copied by the harness every core cycle
  int                sweep_bucket        [            4];
  int                sweep_timer         [            4];
  int                sweep_buckets;

  function new(virtual gsb_ctl_if ctl, virtual gsb_axil_if axil,
               virtual gsb_xgmii_if xgmii[NUM_PORTS_TB], virtual gsb_chan_if chan);
    this.ctl    = ctl;
    bus         = new(axil);
    mon         = new(chan);
    cov         = new();
    templates   = new();
    shadow      = new();
    active[0]   = new();
    latency_tol = 1.0;
    u_rate      = U_RATE;
    next_number = 1000;
    num_ports   = NUM_PORTS_TB;
    foreach (pcs[p]) pcs[p] = new(xgmii[p], p, 2.56);
    foreach (hist_of_group[g]) hist_of_group[g] = -1;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 100) $display("[%0t] ERROR %s", $realtime, msg);
  endfunction

  // Unlocked replicas after a reset are held only to the unlock threshold
  function real tol_of(gsb_frame f);
    return f.hw_locked ? latency_tol : 8.0;
  endfunction

  // Port models and the channel monitor
  task start(const ref real period[NUM_PORTS_TB]);
    foreach (pcs[p]) begin
      port_period[p] = period[p];
      pcs[p].period  = period[p];
    end
    fork
      pcs[0].run();
      pcs[1].run();
      pcs[2].run();
      pcs[3].run();
      pcs[4].run();
      pcs[5].run();
      pcs[6].run();
      pcs[7].run();
      mon.run();
    join_none
  endtask

  task automatic set_rule(int r, logic [159:0] value, logic [159:0] mask, int role, int group,
                          int profile);
    for (int w = 0; w < 5; w++) begin
      bus.wr(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_RULE_VALUE(r, w)), value[32*w+:32]);
      bus.wr(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_RULE_MASK(r, w)), mask[32*w+:32]);
    end
    bus.wr(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_RULE_RESULT(r)), GSB_CLS_RESULT(role, group, profile
           ));
    shadow.rules[r] = '{value & mask, mask, 1'b1, role, group, profile};
  endtask

  task automatic set_field(int p, int f, int offset, int size, logic [63:0] mask);
    bus.wr(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_FIELD(p, f)), GSB_CLS_FIELD(offset, size));
    bus.wr(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_MASK_LO(p, f)), mask[31:0]);
    bus.wr(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_MASK_HI(p, f)), mask[63:32]);
    shadow.fields[p][f] = '{offset, size, mask};
  endtask

  task automatic set_group(int g, int age, bit all_match, bit restart = 0);
    bus.wr(reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP(g)), GSB_CORR_GROUP_AGE(age
           ) | (all_match ? GSB_CORR_GROUP_ALL_MATCH : 0) | (restart ? GSB_CORR_GROUP_RESTART : 0));
    shadow.groups[g].age       = age;
    shadow.groups[g].all_match = all_match;
    shadow.groups[g].restart   = restart;
  endtask

  task automatic set_map(int s, int hist, bit enable);
    bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_MAP(s)), enable ? GSB_ROUTER_MAP_HIST(hist
           ) : (GSB_ROUTER_MAP_HIST(hist) & ~GSB_ROUTER_MAP_HIST(0)));
    shadow.maps[s] = '{hist, enable};
    if (s < NUM_GROUPS_TB) hist_of_group[s] = enable ? hist : -1;
  endtask

  task automatic set_hmap(int h, bit linear, int shift, int offset);
    bus.wr(reg_addr(GSB_BLK_HIST, GSB_HIST_MAP_CONFIG(h)), GSB_HIST_MAP_SHIFT(shift
           ) | (linear ? GSB_HIST_MAP_LINEAR : 0));
    bus.wr(reg_addr(GSB_BLK_HIST, GSB_HIST_MAP_OFFSET(h)), 32'(offset));
    shadow.hmaps[h] = '{linear, shift, offset};
  endtask

  // Model side of an accepted commit
  function automatic void model_commit();
    gsb_settings next = shadow.copy();
    generation = (generation + 1) & 255;
    foreach (next.groups[g]) begin
      if (shadow.groups[g].restart) next.groups[g].fvg = generation;
      next.groups[g].restart = 0;
      shadow.groups[g].restart = 0;
      shadow.groups[g].fvg = next.groups[g].fvg;
    end
    active[generation] = next;
  endfunction

  // Commit write; the generation boundary window is closed by the monitor
  task automatic commit();
    logic [1:0] resp = '0;
    for (int i = 0; i < 1000; i++) begin
      bus.write(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT), GSB_CTRL_COMMIT_REQUEST, resp);
      if (resp == RESP_OKAY) break;
      if (resp != RESP_SLVERR) fail($sformatf("COMMIT write: response %0d", resp));
      overruns++;
      repeat (4) @(posedge ctl.clk_core);
    end
    commit_writes.push_back(bus.last_write_done);
    model_commit();
    gen_windows.push_back('{bus.last_write_done, bus.last_write_done + 200 * CORE_PERIOD, generation
                          });
  endtask

  // Wait for the last commit's classifier copy
  task automatic wait_barrier();
    logic [31:0] status = '0;
    for (int i = 0; i < 2000; i++) begin
      bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_STATUS), status);
      if (!status[0] && !status[3]) return;
      repeat (20) @(posedge ctl.clk_core);
    end
    fail("commit barrier did not complete");
  endtask

  // --------------------------------------------------------------------------
  // Bring-up
  // --------------------------------------------------------------------------

  task automatic reset_all();
    ctl.rst_core_n = 1'b0;
    ctl.rst_port_n = '0;
    repeat (20) @(posedge ctl.clk_core);
    ctl.rst_port_n = '1;
    repeat (3) @(posedge ctl.clk_core);
    ctl.rst_core_n = 1'b1;
    mon.monitor_on = 1;
    repeat (64) @(posedge ctl.clk_core);
    for (int p = 0; p < NUM_PORTS_TB; p++) pcs[p].idle_check = 1;
  endtask

  task automatic wait_ready();
    logic [31:0] value = '0;
    for (int i = 0; i < 4000; i++) begin
      bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), value);
      if (!value[4]) break;
      repeat (50) @(posedge ctl.clk_core);
    end
    if (value[4]) fail("histogram clear did not finish");
    for (int i = 0; i < 4000; i++) begin
      bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_STATUS), value);
      if (value[1]) break;
      repeat (50) @(posedge ctl.clk_core);
    end
    if (!value[1]) fail("correlator table clear did not finish");
  endtask

  task automatic wait_locked();
    logic [31:0] value = '0;
    bit          all = 0;
    for (int i = 0; i < 400; i++) begin
      all = 1;
      for (int p = 0; p < num_ports; p++) begin
        bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_STATUS), value);
        all &= value[0];
      end
      if (all) return;
      repeat (200) @(posedge ctl.clk_core);
    end
    fail("port replicas did not lock");
  endtask

  // Rules, profiles, groups, maps and the first commit
  task automatic configure(int age = 156);
    logic [159:0] mask = '0;
    logic [159:0] value = '0;
    mask[95:80]    = '1;
    mask[119:112]  = '1;
    mask[122]      = 1'b1;
    value[122]     = 1'b1;
    value[119:112] = 8'd17;
    value[95:80]   = 16'd30001;
    set_rule(0, value, mask, int'(ROLE_TICK), 1, 1);
    value[119:112] = 8'd6;
    value[95:80]   = 16'd9001;
    set_rule(1, value, mask, int'(ROLE_ORDER), 1, 2);
    value[119:112] = 8'd17;
    value[95:80]   = 16'd30002;
    set_rule(2, value, mask, int'(ROLE_TICK), 2, 1);
    value[119:112] = 8'd6;
    value[95:80]   = 16'd9002;
    set_rule(3, value, mask, int'(ROLE_ORDER), 2, 2);
    set_field(1, 0, 4, 4, 64'hFFFF_FFFF);
    set_field(2, 0, 2, 4, 64'hFFFF_FFFF);
    set_group(1, age, 1'b0);
    set_group(2, age, 1'b1);
    set_map(1, 0, 1'b1);
    set_map(2, 1, 1'b1);
    set_hmap(0, 1'b0, 4, 0);
    set_hmap(1, 1'b1, 6, 0);
    commit();
    wait_barrier();
  endtask

  task automatic bring_up(int age = 156);
    logic [31:0] config1 = '0;
    reset_all();
    wait_ready();
    bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONFIG1), config1);
    sweep_buckets = int'(config1[31:16]);
    anchor_time();
    configure(age);
    wait_locked();
    base_gen_of_run = generation;
  endtask

  // --------------------------------------------------------------------------
  // Traffic helpers
  // --------------------------------------------------------------------------

  function automatic gsb_frame make_frame(string name, int number, err_e err = ERR_NONE,
                                          int length = 0);
    gsb_frame f = new();
    int       index = templates.find(name);
    if (index < 0) $fatal(1, "no frame template %s", name);
    f.template_name = name;
    f.number = number;
    f.err = err;
    f.data = templates.build(index, number, length);
    if (err == ERR_CODE && f.data.size() < 100) begin
      err   = ERR_FCS;
      f.err = ERR_FCS;
    end
    if (err == ERR_RUNT) begin
      bytes_t cut = new[60];
      foreach (cut[i]) cut[i] = f.data[i];
      set_fcs(cut);
      f.data = cut;
    end
    if (err == ERR_FCS) begin
      int last = f.data.size() - 1;
      f.data[last] = f.data[last] ^ 8'hA5;
    end
    f.length = f.data.size();
    return f;
  endfunction

  // A frame meant for a port that the configuration leaves out goes to a
  // configured port instead, so a scenario keeps its traffic at any size.
  function automatic void send(int port, gsb_frame f, realtime arrival = 0, int gap = 12);
    port = port % num_ports;
    f.arrival = (arrival == 0) ? $realtime : arrival;
    f.gap = gap;
    pcs[port].push(f);
    frames.push_back(f);
  endfunction

  task automatic wait_sent();
    bit busy = 0;
    do begin
      @(posedge ctl.clk_core);
      busy = 0;
      for (int p = 0; p < NUM_PORTS_TB; p++) busy |= pcs[p].busy();
    end while (busy);
  endtask

  // Let every frame finish and the correlator empty
  task automatic drain(int extra_cycles = 3000);
    logic [31:0] status = '0;
    wait_sent();
    repeat (extra_cycles) @(posedge ctl.clk_core);
    for (int i = 0; i < 200; i++) begin
      bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_STATUS), status);
      if (status[0]) break;
      repeat (100) @(posedge ctl.clk_core);
    end
    if (!status[0]) fail("correlator not idle after traffic");
    repeat (200) @(posedge ctl.clk_core);
  endtask

  // Swap by command and wait for the frozen bank's scan
  task automatic swap_and_scan();
    logic [31:0] status = '0;
    bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_CONTROL), GSB_ROUTER_CONTROL_SWAP);
    repeat (20) @(posedge ctl.clk_core);
    for (int i = 0; i < 3000; i++) begin
      bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
      if (status[1] && status[5] && !status[3]) break;
      repeat (50) @(posedge ctl.clk_core);
    end
    if (!(status[1] && status[5])) fail("frozen bank scan did not finish");
  endtask

  task automatic read_corr(output corr_counts_t c);
    logic [31:0] v = '0;
    logic [63:0] w = '0;
    bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_UNMATCHED), v);
    c.unmatched = v;
    bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_EXPIRED), v);
    c.expired = v;
    bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_TABLE_FULL), v);
    c.table_full = v;
    bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_DUPLICATES), v);
    c.duplicates = v;
    bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_REPEATS), v);
    c.repeats = v;
    bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_RETRACTS), v);
    c.retracts = v;
    bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_STALE_PENDING), v);
    c.stale = v;
    bus.rd64(reg_addr(GSB_BLK_CORR, GSB_CORR_SAMPLES_LO), w);
    c.samples = w;
  endtask

  task automatic clear_counters();
    bus.wr(reg_addr(GSB_BLK_CORR, GSB_CORR_CONTROL), GSB_CORR_CONTROL_CLEAR);
    bus.wr(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_CONTROL), GSB_CLS_CONTROL_CLEAR);
    bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_CONTROL), GSB_ROUTER_CONTROL_CLEAR);
    for (int p = 0; p < num_ports; p++)
      bus.wr(reg_addr(GSB_PORT_BASE(p), GSB_PORT_CONTROL),
             GSB_PORT_CONTROL_CLEAR | GSB_PORT_CONTROL_TX_ENABLE | GSB_PORT_CONTROL_RX_ENABLE);
  endtask

  // ----------------------------------------------------------------------------
  // Time anchor and PPS capture
  // ----------------------------------------------------------------------------

  task automatic read_time80(logic [31:0] lo_offset, output real value);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] frac;
    bus.rd(reg_addr(GSB_BLK_TIME, lo_offset), lo);
    bus.rd(reg_addr(GSB_BLK_TIME, lo_offset + 4), hi);
    bus.rd(reg_addr(GSB_BLK_TIME, lo_offset + 8), frac);
    value = real'(longint'({hi, lo})) + real'(frac[15:0]) / 65536.0;
  endtask

  task automatic read_offset(int epoch, output real value);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] frac;
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_OFFSET_FRAC(epoch)), frac);
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_OFFSET_LO(epoch)), lo);
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_OFFSET_HI(epoch)), hi);
    value = real'(longint'({hi, lo})) + real'(frac[15:0]) / 65536.0;
  endtask

  // Raise pps_in a quarter nanosecond after a core clock edge and return that
  // edge, whose U the capture registers must then hold
  task automatic pps_pulse(output realtime edge_time);
    @(posedge ctl.clk_core);
    edge_time = $realtime;
    #(0.25ns);
    ctl.pps_in = 1'b1;
    repeat (16) @(posedge ctl.clk_core);
    ctl.pps_in = 1'b0;
    repeat (8) @(posedge ctl.clk_core);
    pps_captures++;
  endtask

  // Capture registers against each other and the edge count
  task automatic check_capture(output real cap_u, output real cap_w, output int cap_epoch);
    logic [31:0] value;
    real         offset;
    read_time80(GSB_TIME_CAP_U_NS_LO, cap_u);
    read_time80(GSB_TIME_CAP_W_NS_LO, cap_w);
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_CAP_EPOCH), value);
    cap_epoch = int'(value[1:0]);
    read_offset(cap_epoch, offset);
    if (cap_w - cap_u - offset > 1.0e-4 || cap_u + offset - cap_w > 1.0e-4)
      fail($sformatf(
           "PPS capture: W %.4f, U %.4f plus OFFSET[%0d] %.4f", cap_w, cap_u, cap_epoch, offset));
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_CAP_COUNT), value);
    if (int'(value) != pps_captures)
      fail($sformatf("CAP_COUNT %0d, %0d edges driven", value, pps_captures));
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_EVENT), value);
    if ((value & GSB_TIME_EVENT_PPS_CAPTURED) == 0) fail("EVENT.PPS_CAPTURED not set by a capture");
    bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_EVENT), GSB_TIME_EVENT_PPS_CAPTURED);
  endtask

  // Fix U against the testbench clock from one PPS capture
  task automatic anchor_time();
    realtime edge_time;
    real     cap_u;
    real     cap_w;
    int      cap_epoch;
    pps_pulse(edge_time);
    check_capture(cap_u, cap_w, cap_epoch);
    anchor_edge = edge_time;
    anchor_u    = cap_u;
    anchored    = 1;
  endtask

  function real u_at(realtime t);
    return anchor_u + real'(t - anchor_edge) * u_rate;
  endfunction

  // Estimate of U at a simulation time from a snapshot read
  task automatic snapshot_time(output real u_now, output real w_now);
    logic    [31:0] lo = '0;
    logic    [31:0] hi = '0;
    logic    [31:0] frac = '0;
    realtime        t0 = $realtime;
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_U_NS_LO), lo);
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_U_NS_HI), hi);
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_U_FRAC), frac);
    u_now = real'({hi, lo}) + real'(frac[15:0]) / 65536.0;
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_W_NS_LO), lo);
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_W_NS_HI), hi);
    bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_W_FRAC), frac);
    w_now = real'(longint'({hi, lo})) + real'(frac[15:0]) / 65536.0;
  endtask

  function automatic realtime time_of_u(real u);
    return anchor_edge + (u - anchor_u) / u_rate;
  endfunction

  function automatic real model_u_est(gsb_frame f);
    return u_at(f.sof_edge - port_period[f.port]) + real'(f.lane) * LANE_NS;
  endfunction

endclass
