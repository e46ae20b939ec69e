// ============================================================================
// gsb_tb_access.sv : register access rule runs
// ============================================================================

class gsb_access_test extends gsb_stress_test;

  // Sweeper reclaim of the last ticks: age limit, guard and one whole sweep
  localparam int QUIET_CYCLES = 28000;
  localparam int ACCESS_TIMEOUT = 4000;
  localparam int SLOTS = 4;
  localparam int ROUTER_PORT_SOURCES = 16;
  localparam int RINGS = 4;
  localparam int BANKS = 4;

  typedef struct {
    logic [19:0] addr;
    logic [31:0] mask;
  } watch_t;

  watch_t      watched      [$];
  logic [31:0] before_values[$];
  logic [31:0] after_values [$];
  int          accesses;
  int          accesses_ok;

  function new(gsb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Registers that hold still without traffic
  // --------------------------------------------------------------------------

  function automatic void watch(logic [31:0] block, logic [31:0] offset,
                                logic [31:0] mask = 32'hFFFF_FFFF);
    watched.push_back('{reg_addr(block, offset), mask});
  endfunction

  // The time snapshot, CYCLES and BANK_OPS move on their own, and the
  // correlator IDLE bit follows the sweeper.
  function automatic void watch_all(int groups, int hists, int profiles, int streams);
    logic [31:0] control[13] = '{
        GSB_CTRL_ID,
        GSB_CTRL_VERSION,
        GSB_CTRL_CONFIG0,
        GSB_CTRL_CONFIG1,
        GSB_CTRL_COMMIT_STATUS,
        GSB_CTRL_GENERATION,
        GSB_CTRL_COMMIT_LATENCY,
        GSB_CTRL_COMMIT_LATENCY_MAX,
        GSB_CTRL_COMMIT_COUNT,
        GSB_CTRL_IRQ_STATUS,
        GSB_CTRL_IRQ_ENABLE,
        GSB_CTRL_ERROR_STATUS,
        GSB_CTRL_SCRATCH
    };
    logic [31:0] time_regs[17] = '{
        GSB_TIME_CTRL,
        GSB_TIME_STATUS,
        GSB_TIME_EVENT,
        GSB_TIME_INCR_LO,
        GSB_TIME_INCR_HI,
        GSB_TIME_RATE_INCR_LO,
        GSB_TIME_RATE_INCR_HI,
        GSB_TIME_RATE_TIME_LO,
        GSB_TIME_RATE_TIME_HI,
        GSB_TIME_STEP_DELTA_FRAC,
        GSB_TIME_STEP_DELTA_LO,
        GSB_TIME_STEP_DELTA_HI,
        GSB_TIME_STEP_TIME_LO,
        GSB_TIME_STEP_TIME_HI,
        GSB_TIME_PPS_WIDTH,
        GSB_TIME_CAP_EPOCH,
        GSB_TIME_CAP_COUNT
    };
    logic [31:0] port_regs[19] = '{
        GSB_PORT_CONTROL,
        GSB_PORT_STATUS,
        GSB_PORT_MAX_LENGTH,
        GSB_PORT_PROBE_ETHERTYPE,
        GSB_PORT_FRAMES_LO,
        GSB_PORT_FRAMES_HI,
        GSB_PORT_GOOD_FRAMES_LO,
        GSB_PORT_GOOD_FRAMES_HI,
        GSB_PORT_BYTES_LO,
        GSB_PORT_BYTES_HI,
        GSB_PORT_FCS_ERRORS,
        GSB_PORT_RUNTS,
        GSB_PORT_OVERSIZE,
        GSB_PORT_CODE_ERRORS,
        GSB_PORT_PREAMBLE_ERRORS,
        GSB_PORT_GAP_ERRORS,
        GSB_PORT_INGRESS_OVERRUNS,
        GSB_PORT_INGRESS_TRUNCATED,
        GSB_PORT_RECORD_PEAK
    };
    logic [31:0] ring_regs[16] = '{
        GSB_DMA_RING_CONTROL,
        GSB_DMA_RING_SIZE,
        GSB_DMA_RING_BASE_LO,
        GSB_DMA_RING_BASE_HI,
        GSB_DMA_RING_WRITE_INDEX,
        GSB_DMA_RING_READ_INDEX,
        GSB_DMA_RING_FLUSH_TIMEOUT,
        GSB_DMA_RING_IRQ_COUNT,
        GSB_DMA_RING_IRQ_TIMEOUT,
        GSB_DMA_RING_RECORD_NUMBER,
        GSB_DMA_RING_WRITTEN_LO,
        GSB_DMA_RING_WRITTEN_HI,
        GSB_DMA_RING_DROP_FULL,
        GSB_DMA_RING_DROP_STAGING,
        GSB_DMA_RING_DROP_STOPPED,
        GSB_DMA_RING_ERRORS
    };
    watched.delete();

    // Control and time base
    foreach (control[i]) watch(GSB_BLK_CONTROL, control[i]);
    foreach (time_regs[i]) watch(GSB_BLK_TIME, time_regs[i]);
    for (int e = 0; e < 4; e++) begin
      watch(GSB_BLK_TIME, GSB_TIME_OFFSET_FRAC(e));
      watch(GSB_BLK_TIME, GSB_TIME_OFFSET_LO(e));
      watch(GSB_BLK_TIME, GSB_TIME_OFFSET_HI(e));
    end
    for (int i = 0; i < 3; i++) begin
      watch(GSB_BLK_TIME, GSB_TIME_CAP_U_NS_LO + 4 * i);
      watch(GSB_BLK_TIME, GSB_TIME_CAP_W_NS_LO + 4 * i);
    end

    // Ports
    for (int p = 0; p < env.num_ports; p++)
      foreach (port_regs[i]) watch(GSB_PORT_BASE(p), port_regs[i]);

    // Classifier
    watch(GSB_BLK_CLASSIFY, GSB_CLS_STATUS);
    watch(GSB_BLK_CLASSIFY, GSB_CLS_SIZES);
    for (int offset = GSB_CLS_TICK_COUNT; offset <= GSB_CLS_BARRIER_COUNT; offset += 4)
      watch(GSB_BLK_CLASSIFY, offset);
    for (int p = 0; p < profiles; p++)
      for (int f = 0; f < 4; f++) begin
        watch(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_FIELD(p, f));
        watch(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_MASK_LO(p, f));
        watch(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_MASK_HI(p, f));
      end

    // Correlator
    watch(GSB_BLK_CORR, GSB_CORR_STATUS, GSB_CORR_STATUS_READY);
    for (int offset = GSB_CORR_UNMATCHED; offset <= GSB_CORR_SAMPLES_HI; offset += 4)
      watch(GSB_BLK_CORR, offset);
    for (int b = 0; b < BANKS; b++) watch(GSB_BLK_CORR, GSB_CORR_STASH_PEAK(b));
    for (int g = 0; g < groups; g++) begin
      watch(GSB_BLK_CORR, GSB_CORR_GROUP(g));
      for (int n = 0; n < SLOTS; n++) watch(GSB_BLK_CORR, GSB_CORR_GROUP_ACTIVE(n, g));
    end

    // Sample router
    watch(GSB_BLK_ROUTER, GSB_ROUTER_STATUS);
    watch(GSB_BLK_ROUTER, GSB_ROUTER_INTERVAL_PERIOD);
    for (int offset = GSB_ROUTER_SAMPLES; offset <= GSB_ROUTER_SWAP_CONFLICTS; offset += 4)
      watch(GSB_BLK_ROUTER, offset);
    // One map per port source and per probe stream of the build
    for (int s = 0; s < ROUTER_PORT_SOURCES + env.num_probe_streams; s++) begin
      watch(GSB_BLK_ROUTER, GSB_ROUTER_MAP(s));
      for (int n = 0; n < SLOTS; n++) watch(GSB_BLK_ROUTER, GSB_ROUTER_MAP_ACTIVE(n, s));
    end
    for (int r = 0; r < RINGS; r++) begin
      watch(GSB_BLK_ROUTER, GSB_ROUTER_THRESHOLD(r));
      for (int n = 0; n < SLOTS; n++) watch(GSB_BLK_ROUTER, GSB_ROUTER_THRESHOLD_ACTIVE(n, r));
    end

    // Histogram engine and frozen bins
    watch(GSB_BLK_HIST, GSB_HIST_STATUS);
    watch(GSB_BLK_HIST, GSB_HIST_BANK0_INTERVAL);
    watch(GSB_BLK_HIST, GSB_HIST_BANK1_INTERVAL);
    watch(GSB_BLK_HIST, GSB_HIST_FROZEN_INTERVAL);
    for (int k = 0; k < 4; k++) watch(GSB_BLK_HIST, GSB_HIST_QUANTILE_FRACTION(k));
    for (int h = 0; h < hists; h++) begin
      for (int k = 0; k < 4; k++) watch(GSB_BLK_HIST, GSB_HIST_QUANTILE_RESULT(h, k));
      for (int offset = 0; offset <= 32'h20; offset += 4)
        watch(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_LO(h) + offset);
      watch(GSB_BLK_HIST, GSB_HIST_MAP_CONFIG(h));
      watch(GSB_BLK_HIST, GSB_HIST_MAP_OFFSET(h));
    end

    // Probe generator, one lane per port
    watch(GSB_BLK_PROBE_GEN, GSB_PGEN_STATUS);
    watch(GSB_BLK_PROBE_GEN, GSB_PGEN_ETHERTYPE);
    for (int i = 0; i < env.num_ports; i++) begin
      watch(GSB_BLK_PROBE_GEN, GSB_PGEN_FRAMES_LO(i));
      watch(GSB_BLK_PROBE_GEN, GSB_PGEN_FRAMES_HI(i));
      watch(GSB_BLK_PROBE_GEN, GSB_PGEN_ABANDONED(i));
      watch(GSB_BLK_PROBE_GEN, GSB_PGEN_SEQUENCE(i));
      for (int offset = GSB_PGEN_LANE_CONTROL; offset <= GSB_PGEN_LANE_SRC_MAC_HI; offset += 4)
      begin
        watch(GSB_BLK_PROBE_GEN, GSB_PGEN_LANE(i) + offset);
        for (int n = 0; n < SLOTS; n++)
          watch(GSB_BLK_PROBE_GEN, GSB_PGEN_LANE_ACTIVE(n, i) + offset);
      end
    end

    // Probe checker
    watch(GSB_BLK_PROBE_CHK, GSB_PCHK_STATUS);
    watch(GSB_BLK_PROBE_CHK, GSB_PCHK_LOCK_RUN);
    watch(GSB_BLK_PROBE_CHK, GSB_PCHK_LOCK_WINDOW);
    watch(GSB_BLK_PROBE_CHK, GSB_PCHK_LOCK_THRESHOLD);
    for (int s = 0; s < streams; s++) begin
      for (int k = GSB_PCHK_RECEIVED; k <= GSB_PCHK_FLUSHED; k++) begin
        watch(GSB_BLK_PROBE_CHK, GSB_PCHK_STREAM_COUNT_LO(s, k));
        watch(GSB_BLK_PROBE_CHK, GSB_PCHK_STREAM_COUNT_HI(s, k));
      end
      watch(GSB_BLK_PROBE_CHK, GSB_PCHK_EXPECTED(s));
      watch(GSB_BLK_PROBE_CHK, GSB_PCHK_STREAM(s));
      for (int n = 0; n < SLOTS; n++) watch(GSB_BLK_PROBE_CHK, GSB_PCHK_STREAM_ACTIVE(n, s));
    end
    for (int p = 0; p < env.num_ports; p++)
      for (int k = GSB_PCHK_CHECKED_BITS; k <= GSB_PCHK_RESEEDS; k++) begin
        watch(GSB_BLK_PROBE_CHK, GSB_PCHK_LANE_COUNT_LO(p, k));
        watch(GSB_BLK_PROBE_CHK, GSB_PCHK_LANE_COUNT_HI(p, k));
      end

    // Record DMA
    watch(GSB_BLK_DMA, GSB_DMA_STATUS);
    watch(GSB_BLK_DMA, GSB_DMA_IRQ_STATUS);
    watch(GSB_BLK_DMA, GSB_DMA_STRAY_RESPONSES);
    for (int r = 0; r < RINGS; r++)
      foreach (ring_regs[i]) watch(GSB_BLK_DMA, GSB_DMA_RING(r) + ring_regs[i]);
  endfunction

  task automatic snapshot(output logic [31:0] values[$]);
    logic [31:0] value = '0;
    values.delete();
    foreach (watched[i]) begin
      env.bus.rd(watched[i].addr, value);
      values.push_back(value & watched[i].mask);
    end
  endtask

  // --------------------------------------------------------------------------
  // Unaligned accesses
  // --------------------------------------------------------------------------

  // An unaligned write gets SLVERR and leaves the aligned word as it was.
  // The word read back is the target itself unless the target is write-only.
  task automatic unaligned_write(string name, logic [19:0] target, int low, logic [31:0] data,
                                 logic [19:0] readback);
    logic [ 1:0] resp = '0;
    logic [31:0] old_value = '0;
    logic [31:0] new_value = '0;
    accesses++;
    env.bus.rd(readback, old_value);
    if (readback == target && old_value == data)
      env.fail($sformatf("%s: 0x%05h already holds 0x%08h, so a write would not show", name,
                         target, data));
    env.bus.write(target | 20'(low), data, resp);
    env.bus.rd(readback, new_value);
    $display("%s: write 0x%05h = 0x%08h, response %0d, 0x%05h reads 0x%08h then 0x%08h", name,
             target | 20'(low), data, resp, readback, old_value, new_value);
    if (resp !== RESP_SLVERR)
      env.fail($sformatf("%s: write 0x%05h answered %0d, expected SLVERR", name, target | 20'(low),
                         resp));
    if (new_value !== old_value)
      env.fail($sformatf("%s: write 0x%05h changed 0x%05h from 0x%08h to 0x%08h", name,
                         target | 20'(low), readback, old_value, new_value));
    if (resp === RESP_SLVERR && new_value === old_value) accesses_ok++;
  endtask

  // An unaligned read gets SLVERR and zero data. The aligned word must not
  // read zero, or a read answered as the aligned word would not show.
  task automatic unaligned_read(string name, logic [19:0] target, int low, bit read_aligned = 1);
    logic [ 1:0] resp = '0;
    logic [31:0] aligned = '0;
    logic [31:0] data = '0;
    accesses++;
    if (read_aligned) env.bus.rd(target, aligned);
    if (read_aligned && aligned == 0)
      env.fail($sformatf("%s: 0x%05h reads zero, so a read of the aligned word would not show",
                         name, target));
    env.bus.read(target | 20'(low), data, resp);
    $display("%s: read 0x%05h, response %0d, data 0x%08h", name, target | 20'(low), resp, data);
    if (resp !== RESP_SLVERR)
      env.fail($sformatf("%s: read 0x%05h answered %0d, expected SLVERR", name, target | 20'(low),
                         resp));
    if (data !== 32'h0)
      env.fail($sformatf("%s: read 0x%05h returned 0x%08h, expected zero", name, target | 20'(low),
                         data));
    if (resp === RESP_SLVERR && data === 32'h0) accesses_ok++;
  endtask

  // Unmapped blocks answer an aligned access with DECERR, but an unaligned
  // one with SLVERR like every other address
  task automatic unaligned_unmapped(logic [19:0] target, int low);
    logic [ 1:0] resp = '0;
    logic [31:0] data = '0;
    accesses += 2;
    env.bus.write(target | 20'(low), 32'h5A5A_5A5A, resp);
    $display("unmapped: write 0x%05h, response %0d", target | 20'(low), resp);
    if (resp !== RESP_SLVERR)
      env.fail($sformatf("unmapped: write 0x%05h answered %0d, expected SLVERR", target | 20'(low),
                         resp));
    else accesses_ok++;
    env.bus.read(target | 20'(3 - low % 3), data, resp);
    $display("unmapped: read 0x%05h, response %0d, data 0x%08h", target | 20'(3 - low % 3), resp,
             data);
    if (resp !== RESP_SLVERR || data !== 32'h0)
      env.fail($sformatf("unmapped: read 0x%05h answered %0d with 0x%08h, expected SLVERR and zero",
                         target | 20'(3 - low % 3), resp, data));
    else accesses_ok++;
  endtask

  // An unaligned read of U_NS_LO must not take a new time snapshot. The
  // aligned read of the first access takes the snapshot that must hold.
  task automatic unaligned_snapshot_read();
    logic [31:0] snapshot_words[6] = '{
        GSB_TIME_U_NS_HI,
        GSB_TIME_U_FRAC,
        GSB_TIME_W_NS_LO,
        GSB_TIME_W_NS_HI,
        GSB_TIME_W_FRAC,
        GSB_TIME_SNAP_EPOCH
    };
    logic [31:0] held[6];
    logic [31:0] value = '0;
    unaligned_read("time base", reg_addr(GSB_BLK_TIME, GSB_TIME_U_NS_LO), 1);
    foreach (snapshot_words[i]) env.bus.rd(reg_addr(GSB_BLK_TIME, snapshot_words[i]), held[i]);
    repeat (50) @(posedge env.ctl.clk_core);
    unaligned_read("time base", reg_addr(GSB_BLK_TIME, GSB_TIME_U_NS_LO), 2, 1'b0);
    foreach (snapshot_words[i]) begin
      env.bus.rd(reg_addr(GSB_BLK_TIME, snapshot_words[i]), value);
      if (value != held[i])
        env.fail($sformatf(
                 "time base: snapshot word 0x%03h went from 0x%08h to 0x%08h after an unaligned read",
                 snapshot_words[i], held[i], value));
    end
  endtask

  task automatic scenario_unaligned();
    logic [31:0] config0 = '0;
    logic [31:0] sizes = '0;
    logic [31:0] probe_status = '0;
    logic [31:0] quantile = '0;
    logic [19:0] bin;
    int          groups;
    int          hists;
    int          profiles;
    int          streams;
    int          changed = 0;

    // Traffic, so counters, statistics and frozen bins hold values
    env.bring_up();
    env.clear_counters();
    mixed_traffic(30, 400.0);
    env.drain();
    sb.check_all();
    repeat (QUIET_CYCLES) @(posedge env.ctl.clk_core);

    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONFIG0), config0);
    env.bus.rd(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_SIZES), sizes);
    groups   = int'(GSB_CTRL_CONFIG0_NUM_GROUPS(config0));
    hists    = int'(GSB_CTRL_CONFIG0_NUM_HISTS(config0));
    env.bus.rd(reg_addr(GSB_BLK_PROBE_CHK, GSB_PCHK_STATUS), probe_status);
    profiles = int'(GSB_CLS_SIZES_NUM_PROFILES(sizes));
    streams  = int'(GSB_PCHK_STATUS_STREAMS(probe_status));
    if (!(streams inside {2, 4, 8})) env.fail($sformatf("probe checker reports %0d streams", streams));
    watch_all(groups, hists, profiles, streams);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_QUANTILE_RESULT(0, 0)), quantile);
    if (!quantile[31]) env.fail("histogram 0 has no valid quantile, so no frozen bin is known");
    bin = 20'(GSB_HIST_BIN_LO(0, GSB_HIST_QUANTILE_BIN(quantile)));

    // Status flags clear before the accesses
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ERROR_STATUS), 32'hFFFF_FFFF);
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_STATUS), 32'hFFFF_FFFF);
    snapshot(before_values);

    // A unit that never answers is caught by REG_TIMEOUT, so a lost
    // response shows well before the driver's own limit
    env.bus.timeout_cycles = ACCESS_TIMEOUT;

    // Control
    unaligned_write("control", reg_addr(GSB_BLK_CONTROL, GSB_CTRL_SCRATCH), 1, 32'hA5C3_0F01,
                    reg_addr(GSB_BLK_CONTROL, GSB_CTRL_SCRATCH));
    unaligned_write("control", reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT), 2,
                    GSB_CTRL_COMMIT_REQUEST, reg_addr(GSB_BLK_CONTROL, GSB_CTRL_GENERATION));
    unaligned_read("control", reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ID), 3);

    // Time base
    unaligned_write("time base", reg_addr(GSB_BLK_TIME, GSB_TIME_RATE_TIME_LO), 2, 32'h0BAD_1002,
                    reg_addr(GSB_BLK_TIME, GSB_TIME_RATE_TIME_LO));
    unaligned_snapshot_read();

    // Ports
    for (int p = 0; p < env.num_ports; p++) begin
      string name = $sformatf("port %0d", p);
      unaligned_write(name, reg_addr(GSB_PORT_BASE(p), GSB_PORT_CONTROL), 1 + p % 3,
                      GSB_PORT_CONTROL_CLEAR, reg_addr(GSB_PORT_BASE(p), GSB_PORT_CONTROL));
      unaligned_read(name, reg_addr(GSB_PORT_BASE(p), GSB_PORT_MAX_LENGTH), 1 + (p + 1) % 3);
    end

    // Shadow registers of the classifier, correlator, router and histograms
    unaligned_write("classifier", reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_MASK_LO(3, 1)), 1,
                    32'h1234_5678, reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_PROFILE_MASK_LO(3, 1)));
    unaligned_read("classifier", reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_TICK_COUNT), 3);
    unaligned_write("correlator", reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP(5)), 2, 32'h0001_0123,
                    reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP(5)));
    unaligned_read("correlator", reg_addr(GSB_BLK_CORR, GSB_CORR_SAMPLES_LO), 1);
    unaligned_write("sample router", reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_THRESHOLD(3)), 3,
                    32'h0000_4000, reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_THRESHOLD(3)));
    unaligned_read("sample router", reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_SAMPLES), 2);
    unaligned_write("histogram engine", reg_addr(GSB_BLK_HIST, GSB_HIST_MAP_OFFSET(2)), 1,
                    32'h0000_0777, reg_addr(GSB_BLK_HIST, GSB_HIST_MAP_OFFSET(2)));
    unaligned_read("histogram engine", reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_LO(0)), 3);

    // Frozen bins are read-only, so only the read tells an aligned answer apart
    unaligned_write("histogram bins", bin, 2, 32'hFFFF_FFFF, bin);
    unaligned_read("histogram bins", bin, 1);

    // Probe units and the record DMA
    unaligned_write("probe generator", reg_addr(GSB_BLK_PROBE_GEN, GSB_PGEN_ETHERTYPE), 3,
                    32'h0000_1234, reg_addr(GSB_BLK_PROBE_GEN, GSB_PGEN_ETHERTYPE));
    unaligned_read("probe generator", reg_addr(GSB_BLK_PROBE_GEN, GSB_PGEN_ETHERTYPE), 2);
    unaligned_write("probe checker", reg_addr(GSB_BLK_PROBE_CHK, GSB_PCHK_LOCK_THRESHOLD), 1,
                    32'h0000_0033, reg_addr(GSB_BLK_PROBE_CHK, GSB_PCHK_LOCK_THRESHOLD));
    unaligned_read("probe checker", reg_addr(GSB_BLK_PROBE_CHK, GSB_PCHK_LOCK_RUN), 3);
    unaligned_write("record DMA", reg_addr(GSB_BLK_DMA, GSB_DMA_RING(2) + GSB_DMA_RING_BASE_LO), 2,
                    32'h0000_AB00, reg_addr(GSB_BLK_DMA, GSB_DMA_RING(2) + GSB_DMA_RING_BASE_LO));
    unaligned_read("record DMA", reg_addr(GSB_BLK_DMA, GSB_DMA_RING(0) + GSB_DMA_RING_SIZE), 1);
    unaligned_unmapped(20'hC0000, 1);
    unaligned_unmapped(20'hF0010, 2);

    env.bus.timeout_cycles = 200000;

    // Every watched register against its value before the accesses
    snapshot(after_values);
    foreach (watched[i])
    if (after_values[i] !== before_values[i]) begin
      changed++;
      env.fail($sformatf("0x%05h changed from 0x%08h to 0x%08h over the unaligned accesses",
                         watched[i].addr, before_values[i], after_values[i]));
    end
    $display("unaligned: %0d of %0d accesses answered as required, %0d of %0d registers changed",
             accesses_ok, accesses, changed, watched.size());
  endtask

  task run(string name);
    case (name)
      "unaligned": scenario_unaligned();
      default:     super.run(name);
    endcase
  endtask
endclass
