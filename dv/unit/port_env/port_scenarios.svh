// ============================================================================
// port_scenarios.svh : directed and random port scenarios
// ============================================================================

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [15:0] pick_type(int probe_pct);
    /* verilator no_inline_task */
    if ($urandom_range(99, 0) < probe_pct) return ETH_PROBE_DFLT;
    return ($urandom_range(1, 0) != 0) ? ETH_IPV4 : ETH_VLAN_C;
  endfunction

  // Static settings are changed only with the receiver disabled and idle
  task automatic set_max_length(int length);
    reg_write(R_CONTROL, 32'h2);
    repeat (10) @(posedge clk_port);
    reg_write(R_MAX_LENGTH, length);
    reg_write(R_CONTROL, 32'h3);
    repeat (10) @(posedge clk_port);
    m_max = (length > MAX_FRAME) ? MAX_FRAME : length;
  endtask

  // Frame with a control character in place of data byte at
  function automatic void send_with_ctrl(int length, int at, logic [7:0] ctrl, int lane);
    byte unsigned bytes[$];
    make_frame(bytes, length, ETH_IPV4, 1);
    align_to(lane);
    put_preamble();
    foreach (bytes[i]) begin
      if (i == at) put_ctrl(ctrl);
      else put_data(bytes[i]);
    end
    put_ctrl(XGMII_TERM);
    put_idle(11);
  endfunction

  function automatic void send_bad_preamble(int length, int at, logic [7:0] value, bit as_ctrl);
    byte unsigned bytes[$];
    make_frame(bytes, length, ETH_IPV4, 1);
    put_ctrl(XGMII_START);
    for (int i = 1; i < 8; i++) begin
      logic [7:0] b;
      b = (i == 7) ? SFD : PREAMBLE;
      if (i == at) begin
        if (as_ctrl) put_ctrl(value);
        else put_data(value);
      end else begin
        put_data(b);
      end
    end
    foreach (bytes[i]) put_data(bytes[i]);
    put_ctrl(XGMII_TERM);
    put_idle(11);
  endfunction

  task automatic finish_run(bit check_gap = 1);
    wait_drained();
    check_counters(check_gap);
    check_idle();
  endtask

  // --------------------------------------------------------------------------
  // Start lanes
  // --------------------------------------------------------------------------
  task automatic run_lanes();
    int lengths[] = '{64, 65, 71, 72, 100, 127, 128, 129, 136, 200, 300};
    sync_port(8'd3);
    for (int lane = 0; lane < 8; lane++) begin
      foreach (lengths[i]) begin
        align_to(lane);
        send_frame(lengths[i], pick_type(30));
        put_idle($urandom_range(8, 0));
      end
    end
    finish_run();
  endtask

  // --------------------------------------------------------------------------
  // Every error type, in random lanes
  // --------------------------------------------------------------------------
  task automatic run_errors();
    byte unsigned bytes[$];
    sync_port(8'd1);
    set_max_length(300);
    for (int round = 0; round < 6; round++) begin
      // bad FCS
      align_to($urandom_range(7, 0));
      send_frame($urandom_range(200, 64), pick_type(30), 0);
      // runts, with good and bad FCS
      align_to($urandom_range(7, 0));
      send_frame($urandom_range(63, 14), ETH_IPV4, 1);
      align_to($urandom_range(7, 0));
      send_frame($urandom_range(63, 5), ETH_IPV4, 0);
      // oversize and the largest good frame
      align_to($urandom_range(7, 0));
      send_frame($urandom_range(400, 301), pick_type(30), 1);
      align_to($urandom_range(7, 0));
      send_frame(300, ETH_IPV4, 1);
      send_frame(301, ETH_IPV4, 1);
      send_frame(1000, ETH_IPV4, 1);
      // code errors: error character, other control, start inside
      send_with_ctrl($urandom_range(200, 64), $urandom_range(60, 1), XGMII_ERROR, $urandom_range(7, 0
                     ));
      send_with_ctrl($urandom_range(200, 64), $urandom_range(60, 1), 8'h9C, $urandom_range(7, 0));
      send_with_ctrl($urandom_range(200, 64), $urandom_range(60, 1), XGMII_START, $urandom_range(7, 0
                     ));
      // start inside a frame, then a whole good frame up to the terminate,
      // which must not be received
      align_to($urandom_range(7, 0));
      put_preamble();
      repeat ($urandom_range(60, 1)) put_data(8'($urandom));
      make_frame(bytes, $urandom_range(100, 64), ETH_IPV4, 1);
      put_frame(bytes);
      put_idle(11);
      // control character on a word boundary of the frame
      send_with_ctrl(120, 64, XGMII_ERROR, $urandom_range(7, 0));
      send_with_ctrl(120, 0, XGMII_ERROR, $urandom_range(7, 0));
      // preamble and SFD
      align_to($urandom_range(7, 0));
      send_bad_preamble($urandom_range(100, 64), $urandom_range(6, 1), 8'h54, 0);
      align_to($urandom_range(7, 0));
      send_bad_preamble($urandom_range(100, 64), 7, 8'hD4, 0);
      align_to($urandom_range(7, 0));
      send_bad_preamble($urandom_range(100, 64), $urandom_range(7, 1), XGMII_IDLE, 1);
      // preamble cut by a terminate, and an empty frame
      align_to($urandom_range(7, 0));
      put_ctrl(XGMII_START);
      put_data(PREAMBLE);
      put_data(PREAMBLE);
      put_ctrl(XGMII_TERM);
      put_idle(16);
      align_to($urandom_range(7, 0));
      put_preamble();
      put_ctrl(XGMII_TERM);
      put_idle(16);
      // errors between frames
      put_data(8'h5A);
      put_idle(9);
      put_ctrl(XGMII_ERROR);
      put_idle(17);
      put_ctrl(XGMII_TERM);
      put_idle(8);
      send_frame(80, ETH_IPV4, 1);
      // start right after a terminate in the same word: not accepted
      align_to(0);
      make_frame(bytes, 64, ETH_IPV4, 1);
      put_frame(bytes);  // terminate lands in lane 0
      put_idle(2);
      put_frame(bytes);
      put_idle(11);
      send_frame(70, ETH_IPV4, 1);
      put_idle($urandom_range(20, 0));
    end
    finish_run();
  endtask

  // --------------------------------------------------------------------------
  // Frame lengths around the window end
  // --------------------------------------------------------------------------
  // Every length from 119 to 137 bytes in every start lane, at the minimum
  // gap, so the frame ends in each byte of the last window word and of the
  // word after it, with good and bad FCS and as probe frames.
  task automatic run_window_edge();
    sync_port(8'd6);
    for (int lane = 0; lane < 8; lane++) begin
      for (int length = 119; length <= 137; length++) begin
        align_to(lane);
        send_frame(length, pick_type(40), $urandom_range(3, 0) != 0);
      end
    end
    finish_run();
  endtask

  // --------------------------------------------------------------------------
  // Frame right behind a preamble cut by a terminate
  // --------------------------------------------------------------------------
  // A start, 0 to 6 preamble bytes and a terminate in one word begin no frame
  // and count as one gap error word. A whole frame starts in the next word
  // and must be received with that gap error in its end fields.
  logic [7:0] last_probe_gap = '0;

  always @(posedge clk_core) begin
    if (rst_core_n && pword_valid && pword.eof) last_probe_gap = pword.fend.gap_errors;
  end

  task automatic run_preamble_cut_b2b();
    logic [31:0] start_count[5];
    logic [31:0] end_count[5];
    int          offsets[5] = '{R_FRAMES_LO, R_GOOD_LO, R_GAP, R_PREAMBLE, R_RUNTS};
    int          moved[5] = '{1, 1, 1, 0, 0};
    string       names[5] = '{"FRAMES", "GOOD_FRAMES", "GAP_ERRORS", "PREAMBLE_ERRORS", "RUNTS"};
    int          windows;
    int          verdicts;
    sync_port(8'd4);
    for (int round = 0; round < 4; round++) begin
      for (int lane = 0; lane < 7; lane++) begin
        int   preamble_bytes;
        logic probe;
        foreach (offsets[i]) reg_read(offsets[i], start_count[i]);
        windows        = windows_accepted;
        verdicts       = verdicts_received;
        last_probe_gap = '1;

        // Cut start word, then a frame in the very next word
        preamble_bytes = $urandom_range(6 - lane, 0);
        probe          = (round % 2) == 1;
        align_to(lane);
        put_ctrl(XGMII_START);
        repeat (preamble_bytes) put_data(PREAMBLE);
        put_ctrl(XGMII_TERM);
        align_to(0);
        align_to($urandom_range(7, 0));
        send_frame($urandom_range(100, 64), probe ? ETH_PROBE_DFLT : ETH_IPV4);
        put_idle($urandom_range(16, 0));
        wait_drained();

        foreach (offsets[i]) begin
          reg_read(offsets[i], end_count[i]);
          if (end_count[i] - start_count[i] != 32'(moved[i])) begin
            fail($sformatf("lane %0d, %0d preamble bytes: %s moved by %0d, expected %0d", lane,
                           preamble_bytes, names[i], end_count[i] - start_count[i], moved[i]));
          end
        end
        if (windows_accepted != windows + 1 || verdicts_received != verdicts + 1) begin
          fail($sformatf("lane %0d, %0d preamble bytes: %0d windows and %0d verdicts, expected 1",
                         lane, preamble_bytes, windows_accepted - windows,
                         verdicts_received - verdicts));
        end
        if (probe && last_probe_gap != 8'd1) begin
          fail($sformatf("lane %0d, %0d preamble bytes: gap_errors %0d in the probe end fields",
                         lane, preamble_bytes, last_probe_gap));
        end
      end
    end
    finish_run();
  endtask

  // --------------------------------------------------------------------------
  // Line rate with minimum gap
  // --------------------------------------------------------------------------
  task automatic run_linerate(int first, int last, int copies, int probe_pct, bit long_frames);
    sync_port(8'd2);
    set_max_length(MAX_FRAME);
    for (int length = first; length <= last; length++) begin
      for (int i = 0; i < copies; i++) send_frame(length, pick_type(probe_pct));
    end
    if (long_frames) begin
      for (int i = 0; i < 4; i++) send_frame(1518, pick_type(50));
      for (int i = 0; i < 3; i++) send_frame(MAX_FRAME, pick_type(50));
      for (int i = 0; i < 8; i++) send_frame(64, pick_type(50));
    end
    finish_run();
    $display("lengths %0d..%0d at line rate: %0d frames, fewest free FIFO entries %0d", first, last,
             m_frames_seen, rec_free_min);
  endtask

  // Lowest free count of the frame-record FIFO, RAM and output stage together
  int rec_free_min = GSB_CFG_FULL.rec_fifo_depth;
  always @(posedge clk_core) begin
    if (rst_core_n && GSB_CFG_FULL.rec_fifo_depth - int'(u_dut.u_admit.level) < rec_free_min) begin
      rec_free_min = GSB_CFG_FULL.rec_fifo_depth - int'(u_dut.u_admit.level);
    end
  end

  // --------------------------------------------------------------------------
  // Generation tagging and markers
  // --------------------------------------------------------------------------
  task automatic wait_markers();
    int guard = 0;
    while (marker_expect_q.size() != 0 && guard < 100000) begin
      @(posedge clk_core);
      guard++;
    end
    if (marker_expect_q.size() != 0) fail("marker never arrived");
  endtask

  task automatic run_marker();
    sync_port(8'd5);
    // Commit in the middle of a stream of short frames
    for (int i = 0; i < 40; i++) send_frame($urandom_range(90, 64), pick_type(20));
    repeat (30) @(posedge clk_port);
    send_commit(8'd6, 150);
    wait_markers();
    wait_drained();
    // Commit while idle: the marker goes out alone
    send_commit(8'd7, 100);
    wait_markers();
    for (int i = 0; i < 5; i++) send_frame(64, ETH_IPV4);
    wait_drained();
    // Commit during a long frame: marker after its window
    set_max_length(MAX_FRAME);
    send_frame(1518, ETH_IPV4);
    send_frame(3000, ETH_PROBE_DFLT);
    for (int i = 0; i < 6; i++) send_frame(64, ETH_IPV4);
    repeat (40) @(posedge clk_port);
    send_commit(8'd8, 200);
    wait_markers();
    wait_drained();
    // T_c landing exactly between back-to-back frames, many times
    for (int round = 0; round < 20; round++) begin
      for (int i = 0; i < 12; i++) send_frame($urandom_range(80, 64), pick_type(30));
      repeat ($urandom_range(40, 10)) @(posedge clk_port);
      send_commit(8'(9 + round), $urandom_range(120, 60));
      wait_markers();
    end
    finish_run();
    if (markers_received != 23) fail($sformatf("%0d markers, expected 23", markers_received));
  endtask

  // --------------------------------------------------------------------------
  // Markers due inside long probe frames
  // --------------------------------------------------------------------------
  // Every word of a probe frame is a record, so these T_c fall where the
  // port pushes a record in every cycle. Each marker must still leave within
  // the one-window skew of the marker_skew check.
  task automatic run_marker_probe();
    logic [7:0] gen = 8'd60;
    sync_port(gen);
    set_max_length(MAX_FRAME);

    // Idle baseline for the skew check
    gen++;
    send_commit(gen, 100);
    wait_markers();

    // One T_c beyond the window of a 3,000-byte and a 9,216-byte probe
    send_frame(64, ETH_IPV4);
    send_frame(3000, ETH_PROBE_DFLT);
    for (int i = 0; i < 4; i++) send_frame(64, ETH_IPV4);
    gen++;
    send_commit(gen, 400);
    wait_markers();
    wait_drained();

    send_frame(64, ETH_IPV4);
    send_frame(MAX_FRAME, ETH_PROBE_DFLT);
    for (int i = 0; i < 4; i++) send_frame(64, pick_type(50));
    gen++;
    send_commit(gen, 1500);
    wait_markers();
    wait_drained();

    // Four T_c inside one probe frame, the last two one port cycle apart
    send_frame(MAX_FRAME, ETH_PROBE_DFLT);
    send_frame(64, ETH_IPV4);
    begin
      gsb_time_t time_c;
      time_c = replica_now.u + (TIME_W'(600) << TIME_FRAC_W);
      for (int k = 0; k < 4; k++) begin
        gen++;
        send_commit_at(gen, time_c);
        time_c = time_c + ((k == 2) ? (TIME_W'(3) << TIME_FRAC_W) : (TIME_W'(400) << TIME_FRAC_W));
      end
    end
    wait_markers();
    wait_drained();

    // Random lengths, lanes and T_c from the window to past the frame end
    for (int round = 0; round < 30; round++) begin
      int length;
      length = $urandom_range(MAX_FRAME, 400);
      send_frame($urandom_range(90, 64), pick_type(30));
      align_to($urandom_range(7, 0));
      send_frame(length, ETH_PROBE_DFLT, $urandom_range(7, 0) != 0);
      for (int i = 0; i < 3; i++) send_frame($urandom_range(200, 64), pick_type(40));
      gen++;
      send_commit(gen, $urandom_range(length * 8 / 25 + 120, 90));
      wait_markers();
      wait_drained();
    end

    finish_run();
    if (markers_received != int'(gen - 8'd60))
      fail($sformatf("%0d markers, expected %0d", markers_received, gen - 8'd60));
  endtask

  // --------------------------------------------------------------------------
  // Carried markers on frames that are cut or dropped
  // --------------------------------------------------------------------------
  // Both window buffers are held, so the assembler drops a 9,216-byte probe
  // frame at its START. The first marker then rides on one of its words and
  // waits for a buffer, the record FIFO fills, and the frame is cut. The
  // second T_c is swept around the cut, so one round puts its marker on the
  // very word that the cut replaces, and the third falls after the cut.
  // Every marker must still arrive, in order, ahead of newer windows.
  bit          carried_check = 0;
  logic  [7:0] carried_gen;
  int          carried_markers = 0;
  int          carried_converted = 0;
  int          carried_on_cut = 0;
  int          carried_dropped = 0;
  gsb_time_t   carried_cut_time;
  bit          carried_cut_seen = 0;

  always @(posedge clk_core) begin
    if (rst_core_n && carried_check) begin
      if (win_valid && win_ready) begin
        if (win.marker) begin
          if (win.gen != carried_gen + 8'd1)
            fail($sformatf("marker %0d after marker %0d", win.gen, carried_gen));
          carried_gen = win.gen;
          carried_markers++;
        end else if (win.gen != carried_gen) begin
          fail($sformatf("window gen %0d after marker %0d", win.gen, carried_gen));
        end
      end
      if (u_dut.u_admit.in_valid_q && u_dut.u_admit.in_q.marker &&
          u_dut.u_admit.in_q.kind inside {FREC_DATA, FREC_END}) begin
        if (u_dut.u_admit.cut) carried_on_cut++;
        if (u_dut.u_admit.write_frec.kind == FREC_MARKER) carried_converted++;
      end
      if (u_dut.u_admit.cut && !carried_cut_seen) begin
        carried_cut_time = replica_now.u;
        carried_cut_seen = 1;
      end
      if (u_dut.u_asm.do_marker && !u_dut.u_asm.frame_active_q &&
          u_dut.u_asm.rec_data.kind inside {FREC_DATA, FREC_END}) begin
        carried_dropped++;
      end
    end
  end

  task automatic run_marker_probe_cut();
    int               sweep = 16;
    longint           port_ps = 2560;
    logic      [ 7:0] gen = 8'd90;
    int               sent = 0;
    int               rounds = 0;
    logic      [31:0] frames_before;
    logic      [31:0] frames;
    logic      [31:0] overruns;
    logic      [31:0] truncated;
    gsb_time_t        cut_delta;

    sync_port(gen);
    set_max_length(MAX_FRAME);
    reg_read(R_FRAMES_LO, frames_before);
    checking        = 0;
    stall_windows   = 0;
    stall_verdicts  = 0;
    carried_gen     = gen;
    carried_check   = 1;
    cut_delta       = '0;

    // Round -1 finds the cut time, the rest sweep the second T_c across it
    for (int offset = -sweep - 1; offset <= sweep; offset++) begin
      gsb_time_t time_c [3];
      int        guard = 0;

      win_ready_pct = 0;
      carried_cut_seen = 0;
      send_frame(64, ETH_IPV4);
      send_frame(64, ETH_IPV4);
      send_frame(MAX_FRAME, ETH_PROBE_DFLT);
      for (int i = 0; i < 4; i++) send_frame(64, ETH_IPV4);
      sent += 7;

      time_c[0] = replica_now.u + (TIME_W'(500) << TIME_FRAC_W);
      if (offset < -sweep) begin
        time_c[1] = time_c[0] + (TIME_W'(1000) << TIME_FRAC_W);
      end else begin
        time_c[1] = time_c[0] + cut_delta + TIME_W'(longint'(offset) * port_ps * 65536 / 1000);
      end
      time_c[2] = time_c[1] + (TIME_W'(200) << TIME_FRAC_W);
      for (int k = 0; k < 3; k++) begin
        gen++;
        send_commit_at(gen, time_c[k]);
      end

      // Hold the window lane until well past the last T_c
      while (replica_now.u < time_c[2] + (TIME_W'(200) << TIME_FRAC_W)) @(posedge clk_core);
      if (offset < -sweep) begin
        if (!carried_cut_seen) fail("no cut while the first marker waited");
        else cut_delta = carried_cut_time - time_c[0];
      end
      win_ready_pct = 100;
      while (stim.q.size() != 0) @(posedge clk_port);
      repeat (600) @(posedge clk_core);
      while (carried_gen != gen && guard < 20000) begin
        @(posedge clk_core);
        guard++;
      end
      if (carried_gen != gen) fail($sformatf("round %0d: marker %0d missing", offset, carried_gen + 1));
      marker_expect_q.delete();
      rounds++;
    end

    reg_read(R_FRAMES_LO, frames);
    reg_read(R_OVERRUNS, overruns);
    reg_read(R_TRUNCATED, truncated);
    carried_check = 0;
    $display("carried markers: %0d rounds, %0d markers, %0d on a cut END, %0d discarded words",
             rounds, carried_markers, carried_on_cut, carried_converted);
    $display("carried markers: %0d on dropped frames, %0d cuts, %0d overruns", carried_dropped,
             truncated, overruns);
    if (frames - frames_before + overruns != sent)
      fail($sformatf("FRAMES %0d + INGRESS_OVERRUNS %0d, %0d frames sent", frames - frames_before,
                     overruns, sent));
    if (stall_windows != stall_verdicts)
      fail($sformatf("%0d windows, %0d verdicts", stall_windows, stall_verdicts));
    if (carried_markers != 3 * rounds)
      fail($sformatf("%0d markers, expected %0d", carried_markers, 3 * rounds));
    if (carried_on_cut == 0) fail("no marker rode on the word a cut replaced");
    if (carried_converted == 0) fail("no carried marker was discarded with its word");
    if (carried_dropped == 0) fail("no carried marker on a frame the assembler dropped");
    if (busy_slot != 0) fail($sformatf("busy_slot %b with nothing in flight", busy_slot));
  endtask

  // --------------------------------------------------------------------------
  // Backpressure from the classifier
  // --------------------------------------------------------------------------
  task automatic run_backpressure();
    win_ready_pct = 30;
    vrd_ready_pct = 40;
    sync_port(8'd9);
    set_max_length(2000);
    for (int i = 0; i < 600; i++) begin
      send_frame($urandom_range(300, 64), pick_type(40), $urandom_range(9, 0) != 0);
      if ($urandom_range(9, 0) == 0) send_frame($urandom_range(2000, 300), pick_type(50));
    end
    finish_run();
  endtask

  // --------------------------------------------------------------------------
  // Classifier barriers at line rate
  // --------------------------------------------------------------------------
  // The window lane stops for 100 core cycles at a time, the length of a
  // classifier barrier, while minimum frames arrive back to back.
  task automatic run_barrier_stall();
    bit done = 0;
    sync_port(8'd10);
    set_max_length(MAX_FRAME);
    for (int i = 0; i < 2400; i++) send_frame($urandom_range(72, 64), pick_type(30));
    fork
      begin
        while (stim.q.size() != 0) @(posedge clk_port);
        done = 1;
      end
      begin
        while (!done) begin
          repeat ($urandom_range(400, 250)) @(posedge clk_core);
          win_ready_pct = 0;
          repeat (100) @(posedge clk_core);
          win_ready_pct = 100;
        end
      end
    join
    finish_run();
    $display("barrier stalls at line rate: %0d frames, fewest free FIFO entries %0d",
             m_frames_seen, rec_free_min);
  endtask

  // --------------------------------------------------------------------------
  // Long window stall under long probe frames
  // --------------------------------------------------------------------------
  // The model keeps no drops, so this run counts instead: every frame is
  // either delivered whole or counted as an ingress overrun, and the port
  // side never pushes into a full FIFO (assertion in the receiver).
  int stall_windows = 0;
  int stall_verdicts = 0;
  int stall_eofs = 0;
  int stall_bad_eofs = 0;
  int stall_bytes = 0;
  int stall_truncated = 0;

  always @(posedge clk_core) begin
    if (rst_core_n && !checking) begin
      if (win_valid && win_ready && !win.marker) stall_windows++;
      if (vrd_valid && vrd_ready && vrd.kind == VERDICT_END) begin
        if ($test$plusargs("vrddebug")) begin
          $display("%0t verdict tag %0d good %0d length %0d err %b", $time, vrd.tag, vrd.good,
                   vrd.length, vrd.errors);
        end
        stall_verdicts++;
        if (vrd.errors.truncated) stall_truncated++;
      end
      if (pword_valid) begin
        stall_bytes = pword.sof ? int'(pword.bytes) : stall_bytes + int'(pword.bytes);
        if (pword.eof) begin
          stall_eofs++;
          if (!pword.fend.good || stall_bytes != int'(pword.fend.length)) stall_bad_eofs++;
        end
      end
    end
  end

  task automatic run_long_stall();
    int sent = 0;
    int guard = 0;
    logic [31:0] frames;
    logic [31:0] overruns = 0;
    sync_port(8'd11);
    set_max_length(MAX_FRAME);
    checking = 0;
    for (int i = 0; i < 24; i++) begin
      send_frame((i % 3 == 0) ? MAX_FRAME : int'($urandom_range(2000, 64)), ETH_PROBE_DFLT);
      sent++;
    end
    fork
      begin
        while (stim.q.size() != 0) @(posedge clk_port);
      end
      begin
        repeat (4) begin
          win_ready_pct = 0;
          repeat (3000) @(posedge clk_core);
          win_ready_pct = 100;
          repeat (1500) @(posedge clk_core);
        end
      end
    join
    win_ready_pct = 100;
    while (stall_verdicts + int'(overruns) < sent && guard < 20) begin
      repeat (500) @(posedge clk_core);
      reg_read(R_OVERRUNS, overruns);
      guard++;
    end
    reg_read(R_FRAMES_LO, frames);
    reg_read(R_OVERRUNS, overruns);
    $display("long stall: %0d frames sent, %0d delivered, %0d ingress overruns", sent,
             stall_verdicts, overruns);
    if (frames + overruns != sent)
      fail($sformatf("FRAMES %0d + INGRESS_OVERRUNS %0d, %0d frames sent", frames, overruns, sent));
    if (stall_windows != stall_verdicts || stall_eofs != stall_verdicts)
      fail($sformatf("%0d windows, %0d verdicts, %0d probe ends", stall_windows, stall_verdicts,
                     stall_eofs));
    if (stall_bad_eofs != 0) fail($sformatf("%0d probe frames cut or bad", stall_bad_eofs));
    if (overruns == 0) fail("the stall forced no overrun, so the run checked nothing");
    if (busy_slot != 0) fail($sformatf("busy_slot %b with nothing in flight", busy_slot));
  endtask

  // --------------------------------------------------------------------------
  // Commits a few cycles apart
  // --------------------------------------------------------------------------
  // Up to four commits are announced before the first T_c, spaced from one
  // port cycle to a few frames apart, while frames of every length arrive.
  // Each frame must carry the generation whose T_c is the latest at or
  // before its SOF, and every generation gets its own marker, in order.
  task automatic send_commit_at(logic [7:0] gen, gsb_time_t time_c);
    gsb_tc_msg_t msg;
    msg      = '0;
    msg.kind = TC_COMMIT;
    msg.gen  = gen;
    msg.u    = time_c;
    m_pending_q.push_back('{gen: gen, time_c: time_c});
    marker_expect_q.push_back(gen);
    send_tc(msg);
  endtask

  task automatic run_commit_b2b();
    logic [7:0] gen = 8'd40;
    int         commits = 0;
    sync_port(gen);
    set_max_length(MAX_FRAME);
    for (int round = 0; round < 40; round++) begin
      int        count;
      gsb_time_t time_c;
      for (int i = 0; i < 10; i++) begin
        unique case ($urandom_range(3, 0))
          0:       send_frame(64, pick_type(30));
          1:       send_frame($urandom_range(200, 65), pick_type(30));
          2:       send_frame($urandom_range(1518, 200), pick_type(30));
          default: send_frame($urandom_range(400, 64), ETH_PROBE_DFLT);
        endcase
      end
      repeat ($urandom_range(30, 2)) @(posedge clk_port);
      count  = $urandom_range(4, 2);
      time_c = replica_now.u + (TIME_W'($urandom_range(160, 90)) << TIME_FRAC_W);
      for (int k = 0; k < count; k++) begin
        gen++;
        send_commit_at(gen, time_c);
        commits++;
        // Next T_c from a fraction of a port cycle to about three frames later
        time_c = time_c + TIME_W'($urandom_range(80 << TIME_FRAC_W, 1 << (TIME_FRAC_W - 1)));
      end
      wait_markers();
    end
    finish_run();
    if (markers_received != commits)
      fail($sformatf("%0d markers, expected %0d", markers_received, commits));
    $display("commits a few cycles apart: %0d commits, %0d frames", commits, m_frames_seen);
  endtask

  // --------------------------------------------------------------------------
  // Window lane held at a generation marker
  // --------------------------------------------------------------------------
  // Two windows fill both buffers, the marker waits behind them, and long
  // probe frames then arrive at one entry per port cycle. The lane is held
  // for BARRIER_BOUND core cycles from the first entry queued behind the
  // marker. Within the bound nothing may be lost or counted.
  localparam int BARRIER_BOUND = 130;
  localparam int FAULT_STALL = 900;

  int error_events = 0;
  always @(posedge clk_core) if (rst_core_n && error_event) error_events++;

  task automatic hold_at_marker(int cycles);
    int guard = 0;
    while (!(u_dut.u_asm.accept_entry && !u_dut.u_asm.fill_free &&
             rec_head_is_marker()) &&
           guard < 20000) begin
      @(posedge clk_core);
      guard++;
    end
    if (guard == 20000) fail("the marker never waited at the assembler");
    guard = 0;
    while (!(u_dut.u_admit.write && u_dut.u_admit.in_q.kind == FREC_START) && guard < 20000) begin
      @(posedge clk_core);
      guard++;
    end
    repeat (cycles) @(posedge clk_core);
    win_ready_pct = 100;
  endtask

  function automatic bit rec_head_is_marker();
    return u_dut.u_asm.rec_data.kind == FREC_MARKER ||
        (u_dut.u_asm.rec_data.kind == FREC_START &&
         u_dut.u_asm.marks_done_q != u_dut.u_asm.start_marks);
  endfunction

  task automatic queue_marker_stall(logic [7:0] gen, int long_frames);
    win_ready_pct = 0;
    send_frame(64, ETH_IPV4);
    send_frame(64, ETH_IPV4);
    put_idle(8 * 80);
    send_commit(gen, 120);
    for (int i = 0; i < long_frames; i++) send_frame(1518, ETH_PROBE_DFLT);
  endtask

  task automatic run_marker_stall();
    logic [31:0] peak;
    int          sent = 0;
    int          guard = 0;
    logic [31:0] frames;
    logic [31:0] frames_before;
    logic [31:0] overruns = 0;
    logic [31:0] truncated = 0;

    // Within the bound: checked against the model
    sync_port(8'd50);
    set_max_length(MAX_FRAME);
    queue_marker_stall(8'd51, 4);
    hold_at_marker(BARRIER_BOUND);
    wait_markers();
    finish_run();
    reg_read(R_RECORD_PEAK, peak);
    $display("marker held %0d cycles at full push rate: record FIFO peak %0d of %0d", BARRIER_BOUND,
             peak, GSB_CFG_FULL.rec_fifo_depth);
    if (peak < 90) fail($sformatf("peak %0d, the hold did not load the FIFO", peak));
    if (error_events != 0) fail($sformatf("%0d error events within the bound", error_events));

    // Far past the bound: every frame is delivered, cut with a bad verdict,
    // or counted as an overrun, and the error event fires
    reg_read(R_FRAMES_LO, frames_before);
    checking        = 0;
    stall_windows   = 0;
    stall_verdicts  = 0;
    stall_truncated = 0;
    queue_marker_stall(8'd52, 12);
    sent = 14;
    hold_at_marker(FAULT_STALL);
    while (stall_verdicts + int'(overruns) < sent && guard < 40) begin
      repeat (500) @(posedge clk_core);
      reg_read(R_OVERRUNS, overruns);
      guard++;
    end
    reg_read(R_FRAMES_LO, frames);
    reg_read(R_OVERRUNS, overruns);
    reg_read(R_TRUNCATED, truncated);
    $display("marker held %0d cycles: %0d frames sent, %0d delivered, %0d cut, %0d overruns",
             FAULT_STALL, sent, stall_verdicts, truncated, overruns);
    if (frames - frames_before + overruns != sent)
      fail($sformatf("FRAMES %0d + INGRESS_OVERRUNS %0d, %0d frames sent", frames - frames_before,
                     overruns, sent));
    if (stall_windows != stall_verdicts)
      fail($sformatf("%0d windows, %0d verdicts", stall_windows, stall_verdicts));
    if (stall_truncated != int'(truncated))
      fail($sformatf("%0d cut verdicts, INGRESS_TRUNCATED %0d", stall_truncated, truncated));
    if (overruns + truncated == 0) fail("the stall forced no loss, so the run checked nothing");
    if (error_events == 0) fail("no error event for the losses");
    if (busy_slot != 0) fail($sformatf("busy_slot %b with nothing in flight", busy_slot));
  endtask

  // --------------------------------------------------------------------------
  // START refused behind a cut frame
  // --------------------------------------------------------------------------
  // A marker holds the window lane, a probe frame of 400 to 680 bytes fills
  // part of the record FIFO and the 1518-byte probe frame behind it is cut.
  // Once the lane moves, the earlier frame drains ahead of the cut START, so
  // minimum frames arriving then find room and must still be refused. Each
  // round moves the release and the drain against the minimum frames.
  localparam int START_ROOM_ENTRIES = 22;

  int refused_behind_cut = 0;
  int refused_for_room = 0;
  bit cut_open = 0;

  // A cut START can be in the FIFO only from its cut to its bad verdict
  always @(posedge clk_core) begin
    if (rst_core_n && u_dut.u_admit.in_valid_q && u_dut.u_admit.in_q.kind == FREC_START &&
        u_dut.u_admit.drop_start) begin
      if (int'(u_dut.u_admit.free) < START_ROOM_ENTRIES) refused_for_room++;
      else if (cut_open) refused_behind_cut++;
      else fail($sformatf("start refused with %0d free entries and no cut frame",
                          u_dut.u_admit.free));
    end
    if (rst_core_n && u_dut.u_admit.cut) cut_open = 1;
    if (rst_core_n && vrd_valid && vrd_ready && vrd.kind == VERDICT_END && vrd.errors.truncated)
      cut_open = 0;
  end

  task automatic run_cut_refusal();
    int          rounds = 8;
    logic [31:0] overruns;
    logic [31:0] truncated;

    sync_port(8'd60);
    set_max_length(MAX_FRAME);
    checking        = 0;
    stall_truncated = 0;
    error_events    = 0;
    for (int round = 0; round < rounds; round++) begin
      int guard = 0;
      int room_drops = refused_for_room;
      int refused = refused_behind_cut;
      queue_marker_stall(8'(61 + round), 0);
      send_frame(400 + 40 * round, ETH_PROBE_DFLT);
      send_frame(1518, ETH_PROBE_DFLT);
      for (int i = 0; i < 40; i++) send_frame(64, ETH_IPV4);

      // The lane moves once the cut frame has ended on the wire
      while (refused_for_room == room_drops && guard < 20000) begin
        @(posedge clk_core);
        guard++;
      end
      if (refused_for_room == room_drops)
        fail($sformatf("round %0d: no start was dropped for room while the lane was held", round));
      repeat (3 * round) @(posedge clk_core);
      win_ready_pct = 100;
      while (stim.q.size() != 0) @(posedge clk_port);
      repeat (200) @(posedge clk_port);
      check_accounting();
      $display("cut refusal round %0d: %0d starts refused behind the cut START", round,
               refused_behind_cut - refused);
    end

    reg_read(R_OVERRUNS, overruns);
    reg_read(R_TRUNCATED, truncated);
    $display("cut refusal: %0d starts refused behind a cut START, %0d for room, %0d cut, %0d overruns",
             refused_behind_cut, refused_for_room, truncated, overruns);
    if (refused_behind_cut == 0) fail("no start was refused behind the START of a cut frame");
    if (truncated != rounds || stall_truncated != rounds)
      fail($sformatf("INGRESS_TRUNCATED %0d, %0d cut verdicts, expected %0d", truncated,
                     stall_truncated, rounds));
    if (error_events == 0) fail("no error event for the losses");
    if (busy_slot != 0) fail($sformatf("busy_slot %b with nothing in flight", busy_slot));
  endtask

  // --------------------------------------------------------------------------
  // Marker ahead of a frame refused for room
  // --------------------------------------------------------------------------
  // The window lane is held while minimum frames arrive back to back, so the
  // record FIFO refuses their STARTs for room. T_c falls inside the stream,
  // and the first frame at or after it brings the marker. The frame may be
  // dropped, but its marker must reach the window lane once the lane moves,
  // ahead of every window of the new generation. Later rounds place two T_c
  // a few nanoseconds apart, so one refused START brings two markers.
  int         refused_with_markers = 0;
  int         refused_markers_most = 0;
  bit         refused_watch = 0;
  logic [7:0] refused_next_gen;
  logic [7:0] refused_last_gen;

  always @(posedge clk_core) begin
    if (rst_core_n && refused_watch) begin
      if (u_dut.u_admit.in_valid_q && u_dut.u_admit.in_q.kind == FREC_START &&
          u_dut.u_admit.drop_start && u_dut.u_admit.in_q.data[3:1] != '0) begin
        refused_with_markers++;
        if (int'(u_dut.u_admit.in_q.data[3:1]) > refused_markers_most)
          refused_markers_most = int'(u_dut.u_admit.in_q.data[3:1]);
      end
      if (win_valid && win_ready) begin
        if (win.marker) begin
          if (win.gen != refused_next_gen)
            fail($sformatf("marker of generation %0d, expected %0d", win.gen, refused_next_gen));
          refused_next_gen = win.gen + 8'd1;
        end else if (win.gen != refused_next_gen - 8'd1) begin
          fail($sformatf("window of generation %0d after the marker of %0d", win.gen,
                         refused_next_gen - 8'd1));
        end
      end
    end
  end

  task automatic run_marker_refused_start();
    int          rounds = 6;
    int          sent = 0;
    int          guard;
    logic [31:0] frames;
    logic [31:0] overruns;
    logic [ 7:0] gen = 8'd90;

    sync_port(gen);
    set_max_length(MAX_FRAME);
    checking = 0;
    refused_next_gen = gen + 8'd1;
    refused_watch = 1;
    for (int round = 0; round < rounds; round++) begin
      int        room_drops = refused_for_room;
      int        carried = refused_with_markers;
      gsb_time_t time_c;
      win_ready_pct = 0;
      for (int i = 0; i < 150; i++) begin
        send_frame(64, ETH_IPV4);
        sent++;
      end
      guard = 0;
      while (refused_for_room == room_drops && guard < 20000) begin
        @(posedge clk_core);
        guard++;
      end
      if (refused_for_room == room_drops)
        fail($sformatf("round %0d: no start was refused for room", round));
      repeat ($urandom_range(40, 0)) @(posedge clk_port);

      time_c = replica_now.u + (TIME_W'(60 + 7 * round) << TIME_FRAC_W);
      for (int k = 0; k < ((round < 3) ? 1 : 2); k++) begin
        gen++;
        send_commit_at(gen, time_c);
        void'(marker_expect_q.pop_back());
        time_c = time_c + (TIME_W'(2) << TIME_FRAC_W);
      end
      refused_last_gen = gen;
      while (stim.q.size() != 0) @(posedge clk_port);
      repeat (100) @(posedge clk_port);
      if (refused_with_markers == carried)
        fail($sformatf("round %0d: no marker rode on a refused START", round));
      win_ready_pct = 100;
      guard = 0;
      while (refused_next_gen != refused_last_gen + 8'd1 && guard < 20000) begin
        @(posedge clk_core);
        guard++;
      end
      if (refused_next_gen != refused_last_gen + 8'd1)
        fail($sformatf("round %0d: markers up to generation %0d arrived, expected up to %0d",
                       round, refused_next_gen - 8'd1, refused_last_gen));
      repeat (2000) @(posedge clk_core);
    end

    reg_read(R_FRAMES_LO, frames);
    reg_read(R_OVERRUNS, overruns);
    $display("marker on a refused START: %0d frames sent, %0d delivered, %0d overruns",
             sent, frames, overruns);
    $display("marker on a refused START: %0d refused STARTs with markers, up to %0d on one",
             refused_with_markers, refused_markers_most);
    if (refused_markers_most < 2) fail("no refused START brought two markers");
    if (frames + overruns != sent)
      fail($sformatf("FRAMES %0d + INGRESS_OVERRUNS %0d, %0d frames sent", frames, overruns, sent));
    if (busy_slot != 0) fail($sformatf("busy_slot %b with nothing in flight", busy_slot));
  endtask

  // --------------------------------------------------------------------------
  // Transmit path: timestamp insertion, FCS and gap, looped back to receive
  // --------------------------------------------------------------------------
  byte unsigned tx_sent_q[$][$];
  int tx_frames_checked = 0;
  int tx_aborts_seen = 0;
  bit tx_expect_abort = 0;

  task automatic send_probe(int length, int stream, int sequence_number, bit underrun = 0);
    byte unsigned bytes[$];
    int words;
    bytes.delete();
    for (int i = 0; i < length - 4; i++) begin
      logic [7:0] b;
      b = 8'($urandom);
      if (i == 12) b = ETH_PROBE_DFLT[15:8];
      if (i == 13) b = ETH_PROBE_DFLT[7:0];
      if (i == 14) b = 8'(stream);
      if (i == 15 || (i >= 20 && i <= 27)) b = 8'h00;
      if (i >= 16 && i <= 19) b = 8'(sequence_number >> (8 * (19 - i)));
      bytes.push_back(b);
    end
    tx_sent_q.push_back(bytes);
    words = (bytes.size() + 7) / 8;
    for (int k = 0; k < words; k++) begin
      gsb_ptx_word_t w;
      w = '0;
      w.sof = k == 0;
      w.eof = k == words - 1;
      w.bytes = 4'((bytes.size() - 8 * k > 8) ? 8 : bytes.size() - 8 * k);
      for (int i = 0; i < 8 && 8 * k + i < bytes.size(); i++) w.data[8*i+:8] = bytes[8*k+i];
      if (underrun && k == 20) begin
        @(negedge clk_core);
        ptx_valid = 1'b0;
        repeat (60) @(negedge clk_core);
      end
      // Driven and checked mid-cycle; the transfer is at the next rising edge
      @(negedge clk_core);
      ptx_word  = w;
      ptx_valid = 1'b1;
      while (!ptx_ready) @(negedge clk_core);
    end
    @(negedge clk_core);
    ptx_valid = 1'b0;
  endtask

  // Independent transmit checker on the XGMII output
  typedef enum {
    T_IDLE,
    T_PRE,
    T_DATA,
    T_ABORT
  } tstate_e;

  tstate_e      t_state = T_IDLE;
  byte unsigned t_bytes          [$];
  gsb_ts_t      t_sof;
  int           t_pre;
  int           t_gap = 100;
  bit           t_checking = 0;

  function automatic void tx_frame_done();
    byte unsigned        sent   [$];
    logic         [63:0] stamp;
    int                  length;
    if (tx_sent_q.size() == 0) begin
      fail("transmitted frame that was never queued");
      return;
    end
    sent   = tx_sent_q.pop_front();
    length = t_bytes.size();
    if (length != sent.size() + 4)
      fail($sformatf("tx length %0d, expected %0d", length, sent.size() + 4));
    if (crc_of(t_bytes, length) != CRC_RESIDUE) fail("tx FCS wrong");
    stamp = t_sof.u[63:0];
    for (int i = 0; i < sent.size() && i < length; i++) begin
      logic [7:0] expect_byte;
      expect_byte = sent[i];
      if (i == 15) expect_byte = {5'b0, t_sof.epoch, t_sof.locked};
      if (i >= 20 && i <= 27) expect_byte = stamp[8*(27-i)+:8];
      if (t_bytes[i] != expect_byte) begin
        fail($sformatf("tx byte %0d is %h, expected %h", i, t_bytes[i], expect_byte));
        break;
      end
    end
    tx_frames_checked++;
  endfunction

  always @(posedge clk_port) begin
    if (t_checking && rst_port_n) begin
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] b;
        logic       k;
        b = xgmii_txd[8*lane+:8];
        k = xgmii_txc[lane];
        unique case (t_state)
          T_IDLE: begin
            if (k && b == XGMII_START) begin
              if (lane != 0) fail("tx start not in lane 0");
              if (t_gap < 12) fail($sformatf("tx gap %0d bytes", t_gap));
              t_state = T_PRE;
              t_pre   = 0;
              t_sof   = replica_now;
              t_bytes.delete();
            end else begin
              if (!k || b != XGMII_IDLE) fail($sformatf("tx lane %0d not idle: %h", lane, b));
              t_gap++;
            end
          end
          T_ABORT: begin
            if (!(k && b == XGMII_TERM)) fail("tx abort without terminate");
            t_state = T_IDLE;
          end
          T_PRE: begin
            t_pre++;
            if (k || b != ((t_pre == 7) ? SFD : PREAMBLE)) fail("tx preamble");
            if (t_pre == 7) t_state = T_DATA;
          end
          T_DATA: begin
            if (k) begin
              if (b == XGMII_TERM) begin
                tx_frame_done();
              end else if (b == XGMII_ERROR && tx_expect_abort) begin
                tx_aborts_seen++;
                void'(tx_sent_q.pop_front());
              end else begin
                fail($sformatf("tx control %h inside a frame", b));
              end
              // An aborted frame still ends with its terminate
              t_state = (b == XGMII_TERM) ? T_IDLE : T_ABORT;
              t_gap   = 1;
            end else begin
              t_bytes.push_back(b);
            end
          end
        endcase
      end
    end
  end

  task automatic run_tx();
    int lengths[] = '{64, 65, 66, 67, 68, 69, 70, 71, 72, 73, 100, 127, 128, 129, 200, 1518};
    loopback   = 1'b1;
    t_checking = 1'b1;
    sync_port(8'd4);
    set_max_length(MAX_FRAME);
    for (int round = 0; round < 3; round++) begin
      foreach (lengths[i]) send_probe(lengths[i], i % 8, round * 100 + i);
      for (int i = 0; i < 20; i++) send_probe($urandom_range(300, 64), i % 8, i);
    end
    send_probe(MAX_FRAME, 1, 7);
    send_probe(64, 2, 8);
    wait_drained();
    // Underrun in the middle of a frame ends it with an error character
    tx_expect_abort = 1;
    send_probe(400, 3, 9, 1);
    repeat (400) @(posedge clk_port);
    send_probe(64, 3, 10);
    finish_run();
    if (tx_aborts_seen != 1)
      fail($sformatf("%0d aborted transmit frames, expected 1", tx_aborts_seen));
    if (tx_sent_q.size() != 0) fail($sformatf("%0d probe frames never sent", tx_sent_q.size()));
    $display("transmit: %0d frames checked, %0d aborted", tx_frames_checked, tx_aborts_seen);
  endtask

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  // The model stops at once, because a frame cut here never reaches the FIFO
  task automatic port_reset_pulse(int cycles);
    model_hold = 1'b1;
    stim.q.delete();
    @(posedge clk_port);
    rst_port_n <= 1'b0;
    flush_expected = 1;
    @(posedge clk_port);
    model_reset();
    retract_windows  = exp_win_q.size();
    retract_verdicts = exp_vrd_q.size();
    retract_pwords   = exp_pword_q.size();
    model_hold = 1'b0;
    repeat (cycles) @(posedge clk_port);
    // First port cycle after the release: a start that must be ignored
    rst_port_n <= 1'b1;
    send_frame(64, ETH_IPV4);
    m_gap_dont_care = 1;
    // Out of reset but not yet synchronized: these frames are not accepted
    repeat (30) @(posedge clk_port);
    for (int i = 0; i < 3; i++) send_frame(64, ETH_IPV4);
    while (stim.q.size() != 0) @(posedge clk_port);
    repeat (20) @(posedge clk_port);
  endtask

  // Port reset in the middle of a long frame whose window is already out
  task automatic run_flush_token();
    int short_frames;
    logic [31:0] value;
    sync_port(8'd12);
    set_max_length(MAX_FRAME);
    for (int i = 0; i < 6; i++) send_frame(64, ETH_IPV4);
    send_frame(1518, ETH_PROBE_DFLT);
    short_frames = 6;
    while (windows_accepted < short_frames + 1) @(posedge clk_core);
    vrd_ready_pct = 0;  // verdicts queue up across the reset
    repeat (20) @(posedge clk_port);
    port_reset_pulse(20);
    @(posedge clk_core);
    reg_read(R_STATUS, value);
    vrd_ready_pct = 100;
    while (flushes_received == 0) @(posedge clk_core);
    if (verdicts_at_flush != short_frames)
      fail($sformatf("%0d verdicts before the flush, expected %0d", verdicts_at_flush, short_frames));
    check_accounting();
    sync_port(8'd12);
    for (int i = 0; i < 30; i++) send_frame($urandom_range(200, 64), pick_type(30));
    // A second reset while a window waits for the classifier
    wait_drained();
    check_accounting();
    win_ready_pct = 0;
    send_frame(64, ETH_IPV4);
    send_frame(300, ETH_IPV4);
    // Both ends must reach the assembler before the reset, so that both
    // frames are counted and only their verdicts are left to retract
    repeat (80) @(posedge clk_port);
    port_reset_pulse(10);
    repeat (30) @(posedge clk_core);
    win_ready_pct = 100;
    while (flushes_received < 2) @(posedge clk_core);
    check_accounting();
    sync_port(8'd12);
    for (int i = 0; i < 30; i++) send_frame($urandom_range(200, 64), pick_type(30));
    finish_run(0);
    if (flushes_received != 2) fail($sformatf("%0d flush tokens, expected 2", flushes_received));
  endtask

  // Wait for the flush token of a reset, bounded so a hang fails the run
  task automatic wait_flush(int count, output bit arrived);
    int guard = 0;
    while (flushes_received < count && guard < FLUSH_WAIT_CYCLES) begin
      @(posedge clk_core);
      guard++;
    end
    arrived = flushes_received >= count;
    if (!arrived) begin
      fail($sformatf("no flush token %0d core cycles after the reset, window valid %0d",
                     FLUSH_WAIT_CYCLES, win_valid));
    end
  endtask

  // Port reset while complete windows are held back by the classifier
  task automatic run_reset_ready_window();
    int accepted;
    int verdicts;
    bit arrived;
    sync_port(8'd14);
    set_max_length(MAX_FRAME);
    for (int i = 0; i < 10; i++) send_frame($urandom_range(200, 64), pick_type(30));
    wait_drained();
    check_accounting();

    // Two ended frames, both windows complete and not taken
    win_ready_pct = 0;
    send_frame(64, ETH_IPV4);
    send_frame(300, ETH_IPV4);
    repeat (80) @(posedge clk_port);
    if (!win_valid) fail("no window waiting when the first reset begins");
    accepted = windows_accepted;
    verdicts = verdicts_received;
    fork
      begin
        while (!port_in_reset) @(posedge clk_core);
        win_ready_pct = 100;
      end
    join_none
    port_reset_pulse(10);
    wait_flush(1, arrived);
    if (!arrived) return;
    if (windows_accepted != accepted) fail("a window held at the reset was delivered");
    if (verdicts_received != verdicts) fail("a verdict of a dropped window was delivered");
    check_accounting();
    sync_port(8'd14);
    for (int i = 0; i < 20; i++) send_frame($urandom_range(200, 64), pick_type(30));
    wait_drained();
    check_accounting();

    // A frame in progress whose window is complete and held
    win_ready_pct = 0;
    send_frame(64, ETH_IPV4);
    send_frame(MAX_FRAME, ETH_IPV4);
    repeat (60) @(posedge clk_port);
    if (!win_valid) fail("no window waiting when the second reset begins");
    accepted = windows_accepted;
    fork
      begin
        while (!port_in_reset) @(posedge clk_core);
        win_ready_pct = 100;
      end
    join_none
    port_reset_pulse(10);
    wait_flush(2, arrived);
    if (!arrived) return;
    if (windows_accepted != accepted) fail("a window held at the reset was delivered");
    check_accounting();
    sync_port(8'd14);
    for (int i = 0; i < 30; i++) send_frame($urandom_range(200, 64), pick_type(30));
    finish_run(0);
    if (flushes_received != 2) fail($sformatf("%0d flush tokens, expected 2", flushes_received));
  endtask

  // Port reset while the flush token waits on the verdict lane, with frames
  // after the SYNC complete before the token is accepted. The classifier
  // model refuses their windows until the token and its lag have passed,
  // and the port must keep each of them for delivery after it.
  task automatic run_reset_flush_hold();
    int rounds = 6;
    int accepted;
    int guard;
    bit arrived;
    sync_port(8'd15);
    set_max_length(MAX_FRAME);
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < 10; i++) send_frame($urandom_range(400, 64), pick_type(30));
      wait_drained();
      check_accounting();

      // Windows out, verdicts held, both ends in the assembler
      accepted = windows_accepted;
      vrd_ready_pct = 0;
      for (int i = 0; i < 3; i++) send_frame($urandom_range(200, 64), pick_type(0));
      guard = 0;
      while (windows_accepted < accepted + 3 && guard < 2000) begin
        @(posedge clk_core);
        guard++;
      end
      repeat (80) @(posedge clk_port);
      port_reset_pulse($urandom_range(12, 1));

      // Frames after the SYNC, received while the token still waits
      sync_port(8'd15);
      for (int i = 0; i < 3; i++) send_frame($urandom_range(200, 64), pick_type(0));
      while (stim.q.size() != 0) @(posedge clk_port);
      repeat ($urandom_range(80, 20)) @(posedge clk_port);
      vrd_ready_pct = 100;
      wait_flush(round + 1, arrived);
      if (!arrived) return;
      wait_drained();
      check_accounting();
    end
    finish_run(0);
    if (flushes_received != rounds)
      fail($sformatf("%0d flush tokens, expected %0d", flushes_received, rounds));
    if (u_cls.refused_cycles == 0) fail("no window was refused behind a flush token");
  endtask

  // Port reset while a commit is pending, and release in mid-barrier
  task automatic run_reset_around_commit();
    sync_port(8'd20);
    set_max_length(MAX_FRAME);
    for (int i = 0; i < 20; i++) send_frame($urandom_range(100, 64), ETH_IPV4);
    send_frame(2000, ETH_IPV4);
    while (windows_accepted < 21) @(posedge clk_core);
    send_commit(8'd21, 3000);
    repeat (20) @(posedge clk_port);
    // The reset comes before T_c: this port never sends marker 21
    void'(marker_expect_q.pop_back());
    port_reset_pulse(16);
    while (flushes_received == 0) @(posedge clk_core);
    check_accounting();
    // Commit 22 was accepted while the port was in reset; SYNC carries it
    sync_port(8'd22);
    // A commit right behind the SYNC, as when a barrier was pending
    send_commit(8'd23, 80);
    for (int i = 0; i < 30; i++) send_frame($urandom_range(100, 64), pick_type(20));
    wait_markers();
    finish_run(0);
  endtask

  // Every counter of the port, in register order
  localparam int COUNTER_FIRST = R_FRAMES_LO;
  localparam int COUNTER_LAST = R_RECORD_PEAK;
  localparam int COUNTER_WORDS = (COUNTER_LAST - COUNTER_FIRST) / 4 + 1;
  // The token is offered in the cycle after the fourth core edge that
  // follows the release: two edges of reset synchronizer, two of port_up
  localparam int FLUSH_RELEASE_EDGES = 5;

  task automatic read_counters(output logic [31:0] values[COUNTER_WORDS]);
    for (int i = 0; i < COUNTER_WORDS; i++) reg_read(COUNTER_FIRST + 4 * i, values[i]);
  endtask

  task automatic expect_counters(const ref logic [31:0] saved[COUNTER_WORDS], input string when);
    logic [31:0] current[COUNTER_WORDS];
    read_counters(current);
    for (int i = 0; i < COUNTER_WORDS; i++) begin
      if (current[i] !== saved[i]) begin
        fail($sformatf("counter at %h is %0d after %s, %0d before", COUNTER_FIRST + 4 * i,
                       current[i], when, saved[i]));
      end
    end
  endtask

  // Core edges from the release to the first offer of the flush token
  int flush_offer_edges = -1;
  bit flush_offer_watch = 0;
  bit flush_offer_check = 0;

  always @(posedge clk_core) begin
    if (flush_offer_check && rst_core_n && vrd_valid && vrd.kind == VERDICT_FLUSH && !rst_port_n)
      fail("flush token offered while rst_port_n is low");
  end

  task automatic watch_flush_offer();
    int edges;
    flush_offer_edges = -1;
    flush_offer_watch = 1;
    fork
      begin
        @(posedge rst_port_n);
        edges = 0;
        do begin
          @(posedge clk_core);
          edges++;
        end while (!(vrd_valid && vrd.kind == VERDICT_FLUSH) && edges < FLUSH_WAIT_CYCLES);
        flush_offer_edges = edges;
        flush_offer_watch = 0;
      end
    join_none
  endtask

  task automatic check_flush_offer(string label);
    while (flush_offer_watch) @(posedge clk_core);
    $display("%s: flush token offered %0d core edges after the release", label,
             flush_offer_edges);
    if (flush_offer_edges < 1 || flush_offer_edges > FLUSH_RELEASE_EDGES)
      fail($sformatf("%s: flush token offered %0d core edges after the release, bound %0d",
                     label, flush_offer_edges, FLUSH_RELEASE_EDGES));
  endtask

  // Port resets leave the counters as they were, a frame cut by a reset is
  // not counted, and each reset is followed by exactly one flush token
  task automatic run_reset_counters();
    logic [31:0] saved[COUNTER_WORDS];
    bit arrived;
    flush_offer_check = 1;
    sync_port(8'd40);
    for (int i = 0; i < 12; i++) send_frame($urandom_range(300, 64), pick_type(20));
    wait_drained();
    check_counters(1);
    check_accounting();

    // A long frame cut after its window went out
    read_counters(saved);
    send_frame(1518, ETH_IPV4);
    while (windows_accepted < 13) @(posedge clk_core);
    repeat (20) @(posedge clk_port);
    watch_flush_offer();
    port_reset_pulse(20);
    wait_flush(1, arrived);
    check_flush_offer("cut frame");
    expect_counters(saved, "a reset that cut a frame");
    check_accounting();

    // Nothing to retract
    sync_port(8'd41);
    for (int i = 0; i < 8; i++) send_frame($urandom_range(300, 64), pick_type(20));
    wait_drained();
    check_accounting();
    read_counters(saved);
    watch_flush_offer();
    port_reset_pulse(12);
    wait_flush(2, arrived);
    check_flush_offer("idle port");
    repeat (FLUSH_WAIT_CYCLES) @(posedge clk_core);
    if (flushes_received != 2)
      fail($sformatf("%0d flush tokens after two resets", flushes_received));
    expect_counters(saved, "a reset of an idle port");
    check_accounting();

    // A long reset, with traffic on the wire throughout
    sync_port(8'd42);
    wait_drained();
    read_counters(saved);
    watch_flush_offer();
    model_hold = 1'b1;
    @(posedge clk_port);
    rst_port_n <= 1'b0;
    flush_expected = 1;
    @(posedge clk_port);
    model_reset();
    retract_windows  = exp_win_q.size();
    retract_verdicts = exp_vrd_q.size();
    retract_pwords   = exp_pword_q.size();
    for (int i = 0; i < 6; i++) send_frame($urandom_range(300, 64), ETH_IPV4);
    while (stim.q.size() != 0) @(posedge clk_port);
    repeat (300) @(posedge clk_port);
    if (flushes_received != 2) fail("flush token before the release of a long reset");
    model_hold = 1'b0;
    rst_port_n <= 1'b1;
    m_gap_dont_care = 1;
    wait_flush(3, arrived);
    check_flush_offer("long reset");
    expect_counters(saved, "a long reset");
    check_accounting();

    sync_port(8'd43);
    for (int i = 0; i < 20; i++) send_frame($urandom_range(300, 64), pick_type(20));
    finish_run(0);
    if (flushes_received != 3)
      fail($sformatf("%0d flush tokens, expected 3", flushes_received));
  endtask

  // --------------------------------------------------------------------------
  // Counts waiting at a port reset
  // --------------------------------------------------------------------------
  // With the window lane held, the assembler drops a 9,216-byte probe frame
  // at its START and carries the gap errors reported with it. A minimum frame
  // then waits in the record FIFO and gap errors wait in the port domain when
  // the port is reset. None of these counts may reach the counters, so the
  // first frame after the reset reports only the gap errors sent after it.
  task automatic put_gap_words(int count);
    for (int i = 0; i < count; i++) begin
      align_to(0);
      put_ctrl(XGMII_ERROR);
      put_idle(7);
    end
  endtask

  function automatic longint unsigned counter_at(const ref logic [31:0] values[COUNTER_WORDS],
                                                 input int offset, input bit wide);
    int index;
    index = (offset - COUNTER_FIRST) / 4;
    return wide ? {values[index+1], values[index]} : longint'(values[index]);
  endfunction

  task automatic expect_moved(string name, int offset, bit wide,
                              const ref logic [31:0] saved[COUNTER_WORDS],
                              const ref logic [31:0] current[COUNTER_WORDS],
                              input longint unsigned by);
    longint unsigned moved;
    moved = counter_at(current, offset, wide) - counter_at(saved, offset, wide);
    if (moved != by) fail($sformatf("%s moved by %0d across the reset, model %0d", name, moved, by));
  endtask

  task automatic run_reset_carry();
    logic [31:0] saved  [COUNTER_WORDS];
    logic [31:0] current[COUNTER_WORDS];
    counts_t     at_reset;
    bit          arrived;

    sync_port(8'd44);
    set_max_length(MAX_FRAME);
    for (int i = 0; i < 12; i++) begin
      put_gap_words($urandom_range(2, 0));
      send_frame($urandom_range(300, 64), pick_type(20));
    end
    wait_drained();
    check_counters(1);
    check_accounting();

    // Dropped frame, waiting frame and waiting gap errors
    checking      = 0;
    win_ready_pct = 0;
    send_frame(64, ETH_IPV4);
    send_frame(64, ETH_IPV4);
    put_gap_words(6);
    send_frame(MAX_FRAME, ETH_PROBE_DFLT);
    put_gap_words(4);
    send_frame(64, ETH_IPV4);
    put_gap_words(3);
    while (stim.q.size() != 0) @(posedge clk_port);
    repeat (100) @(posedge clk_port);
    if (u_dut.u_asm.gap_carry_q == 0) fail("the assembler carries no gap count into the reset");
    if (u_dut.u_rx.gap_count_q == 0) fail("no gap count waits in the port domain");
    read_counters(saved);
    at_reset = m_counts;

    // Quiet wire around the reset, so every gap error after it is known
    checking   = 1;
    model_hold = 1'b1;
    @(posedge clk_port);
    rst_port_n <= 1'b0;
    flush_expected = 1;
    @(posedge clk_port);
    model_reset();
    retract_windows  = exp_win_q.size();
    retract_verdicts = exp_vrd_q.size();
    retract_pwords   = exp_pword_q.size();
    repeat (12) @(posedge clk_port);
    rst_port_n <= 1'b1;
    model_hold    = 1'b0;
    win_ready_pct = 100;
    wait_flush(1, arrived);
    if (!arrived) return;
    check_accounting();

    // Two gap error words, then a probe frame that reports them
    sync_port(8'd45);
    put_gap_words(2);
    send_frame(200, ETH_PROBE_DFLT);
    for (int i = 0; i < 12; i++) send_frame($urandom_range(300, 64), pick_type(20));
    wait_drained();
    read_counters(current);
    expect_moved("FRAMES", R_FRAMES_LO, 1, saved, current, m_counts.frames - at_reset.frames);
    expect_moved("GOOD_FRAMES", R_GOOD_LO, 1, saved, current, m_counts.good - at_reset.good);
    expect_moved("BYTES", R_BYTES_LO, 1, saved, current, m_counts.bytes - at_reset.bytes);
    expect_moved("FCS_ERRORS", R_FCS, 0, saved, current, m_counts.fcs - at_reset.fcs);
    expect_moved("RUNTS", R_RUNTS, 0, saved, current, m_counts.runts - at_reset.runts);
    expect_moved("OVERSIZE", R_OVERSIZE, 0, saved, current, m_counts.oversize - at_reset.oversize);
    expect_moved("CODE_ERRORS", R_CODE, 0, saved, current, m_counts.code - at_reset.code);
    expect_moved("PREAMBLE_ERRORS", R_PREAMBLE, 0, saved, current,
                 m_counts.preamble - at_reset.preamble);
    expect_moved("GAP_ERRORS", R_GAP, 0, saved, current, m_counts.gap - at_reset.gap);
    expect_moved("INGRESS_OVERRUNS", R_OVERRUNS, 0, saved, current, 0);
    expect_moved("INGRESS_TRUNCATED", R_TRUNCATED, 0, saved, current, 0);
    $display("counts at a reset: GAP_ERRORS %0d before, %0d after, %0d sent after the reset",
             counter_at(saved, R_GAP, 0), counter_at(current, R_GAP, 0),
             m_counts.gap - at_reset.gap);
    check_idle();
    if (flushes_received != 1) fail($sformatf("%0d flush tokens, expected 1", flushes_received));
  endtask

  // RX_ENABLE cleared inside a frame: the frame completes with its own
  // verdict, and starts refused while it is clear count nowhere
  task automatic run_rx_enable_traffic();
    logic [31:0] frames;
    logic [31:0] good;
    logic [31:0] gap;
    logic [31:0] frames_after;
    logic [31:0] good_after;
    logic [31:0] gap_after;
    int accepted;
    sync_port(8'd50);
    for (int i = 0; i < 10; i++) send_frame($urandom_range(300, 64), pick_type(20));
    wait_drained();
    check_counters(1);
    reg_read(R_FRAMES_LO, frames);
    reg_read(R_GOOD_LO, good);
    reg_read(R_GAP, gap);

    // Clear RX_ENABLE about 40 port cycles into a 1518-byte frame
    send_frame(1518, ETH_IPV4);
    repeat (40) @(posedge clk_port);
    if (stim.q.size() < 8 * 100) fail("the long frame is not in progress at the write");
    reg_write(R_CONTROL, 32'h2);
    m_enable = 0;
    for (int i = 0; i < 6; i++) send_frame($urandom_range(300, 64), ETH_IPV4);
    wait_drained();
    accepted = windows_accepted;
    reg_read(R_FRAMES_LO, frames_after);
    reg_read(R_GOOD_LO, good_after);
    if (frames_after != frames + 1 || good_after != good + 1)
      fail($sformatf("FRAMES +%0d GOOD_FRAMES +%0d, expected +1 each for the cut-off frame",
                     frames_after - frames, good_after - good));

    // Starts refused while clear
    for (int i = 0; i < 6; i++) send_frame($urandom_range(300, 64), ETH_IPV4);
    while (stim.q.size() != 0) @(posedge clk_port);
    repeat (200) @(posedge clk_port);
    if (windows_accepted != accepted) fail("a window of a refused frame was delivered");
    reg_read(R_FRAMES_LO, frames);
    if (frames != frames_after) fail("a refused frame was counted in FRAMES");

    // Enabled again: the gap count reported with the next frame is zero
    reg_write(R_CONTROL, 32'h3);
    repeat (10) @(posedge clk_port);
    m_enable = 1;
    for (int i = 0; i < 4; i++) send_frame($urandom_range(300, 64), pick_type(20));
    wait_drained();
    reg_read(R_GAP, gap_after);
    if (gap_after != gap)
      fail($sformatf("GAP_ERRORS +%0d across refused frames", gap_after - gap));
    reg_read(R_FRAMES_LO, frames_after);
    if (frames_after != frames + 4)
      fail($sformatf("FRAMES +%0d after enabling, expected +4", frames_after - frames));
    finish_run(1);
  endtask

  // --------------------------------------------------------------------------
  // Settings changed while a frame arrives
  // --------------------------------------------------------------------------
  // The host procedure: RX_ENABLE clear, new value, RX_ENABLE set. A frame
  // is judged with the MAX_LENGTH and PROBE_ETHERTYPE in force at its
  // accepted start, the frames after it with the new values.
  localparam logic [15:0] PROBE_TYPE_OTHER = 16'h1234;

  task automatic change_setting(int offset, logic [31:0] value);
    reg_write(R_CONTROL, 32'h2);
    m_enable = 0;
    reg_write(offset, value);
    if (offset == R_MAX_LENGTH) m_max = value;
    else m_probe_type = value[15:0];
    reg_write(R_CONTROL, 32'h3);
    repeat (10) @(posedge clk_port);
    m_enable = 1;
  endtask

  task automatic read_moves(output logic [31:0] good, output logic [31:0] oversize);
    reg_read(R_GOOD_LO, good);
    reg_read(R_OVERSIZE, oversize);
  endtask

  task automatic run_settings_in_frame();
    logic [31:0] good;
    logic [31:0] oversize;
    logic [31:0] good_after;
    logic [31:0] oversize_after;
    int          pwords;
    sync_port(8'd60);
    set_max_length(9216);
    for (int i = 0; i < 6; i++) send_frame($urandom_range(300, 64), pick_type(30));
    wait_drained();
    read_moves(good, oversize);

    // A 3,356-byte tick, MAX_LENGTH set to 1518 about 150 ns after its SOF
    send_frame(3356, ETH_IPV4);
    repeat (58) @(posedge clk_port);
    if (stim.q.size() < 8 * 300) fail("the tick is not in progress at the MAX_LENGTH change");
    change_setting(R_MAX_LENGTH, 1518);
    wait_drained();
    read_moves(good_after, oversize_after);
    if (good_after != good + 1 || oversize_after != oversize)
      fail($sformatf("tick: GOOD_FRAMES +%0d OVERSIZE +%0d, expected +1 and +0",
                     good_after - good, oversize_after - oversize));

    // Frames after the change see 1518, in every lane and back to back
    read_moves(good, oversize);
    for (int lane = 0; lane < 8; lane++) begin
      align_to(lane);
      send_frame(1518, ETH_IPV4);
      send_frame(1519, ETH_IPV4);
    end
    send_frame(3356, ETH_IPV4);
    wait_drained();
    read_moves(good_after, oversize_after);
    if (good_after != good + 8 || oversize_after != oversize + 9)
      fail($sformatf("after the change: GOOD_FRAMES +%0d OVERSIZE +%0d, expected +8 and +9",
                     good_after - good, oversize_after - oversize));

    // A 1,500-byte probe frame, PROBE_ETHERTYPE changed while it arrives.
    // Every word of it goes to the probe lane.
    pwords = pwords_received;
    send_frame(1500, ETH_PROBE_DFLT);
    repeat (40) @(posedge clk_port);
    if (stim.q.size() < 8 * 100) fail("the probe frame is not in progress at the change");
    change_setting(R_PROBE_TYPE, PROBE_TYPE_OTHER);
    wait_drained();
    if (pwords_received - pwords != 188)
      fail($sformatf("probe frame: %0d probe words, expected 188", pwords_received - pwords));

    // The next frames are judged with the new EtherType
    pwords = pwords_received;
    send_frame(300, PROBE_TYPE_OTHER);
    send_frame(300, ETH_PROBE_DFLT);
    align_to(5);
    send_frame(200, PROBE_TYPE_OTHER);
    wait_drained();
    if (pwords_received - pwords != 38 + 25)
      fail($sformatf("after the change: %0d probe words, expected 63", pwords_received - pwords));
    finish_run();
  endtask

  // A probe frame whose start is accepted in the last port cycles before
  // the RX_ENABLE clear arrives, with PROBE_ETHERTYPE changed right after.
  // The change then reaches the port before the frame's second word. Whether
  // a start that close to the write is accepted is left open, so each trial
  // is checked on what came out. The lockstep model is held meanwhile.
  localparam int EDGE_LENGTH = 200;
  localparam int EDGE_WORDS = EDGE_LENGTH / 8;

  bit          edge_watch = 0;
  int          edge_windows;
  int          edge_verdicts;
  int          edge_good;
  int          edge_pwords;
  int          edge_eofs;
  int          edge_accept_cycle;
  int          edge_change_cycle;
  int          edge_port_cycle = 0;
  logic [15:0] edge_type_seen;

  always @(posedge clk_core) begin
    if (edge_watch && rst_core_n) begin
      if (win_valid && win_ready && !win.marker) edge_windows++;
      if (vrd_valid && vrd_ready && vrd.kind == VERDICT_END) begin
        edge_verdicts++;
        if (vrd.good) edge_good++;
      end
      if (pword_valid) begin
        edge_pwords++;
        if (pword.eof) edge_eofs++;
      end
    end
  end

  // Port cycles of the accepted start and of the change as the receiver
  // sees them, used only to show that the sweep reached the close case
  always @(posedge clk_port) begin
    edge_port_cycle++;
    if (edge_watch) begin
      if (u_dut.u_rx.pre_r && u_dut.rx_enable) edge_accept_cycle = edge_port_cycle;
      if (u_dut.probe_type != edge_type_seen && edge_change_cycle < 0)
        edge_change_cycle = edge_port_cycle;
    end
  end

  task automatic run_probe_type_edge();
    logic [15:0] current;
    logic [15:0] next;
    logic [31:0] frames;
    logic [31:0] frames_after;
    int          accepted = 0;
    int          refused = 0;
    int          close = 0;
    sync_port(8'd70);
    for (int i = 0; i < 6; i++) send_frame($urandom_range(300, 64), pick_type(30));
    wait_drained();
    check_accounting();
    reg_read(R_FRAMES_LO, frames);

    model_hold = 1'b1;
    checking   = 0;
    current    = ETH_PROBE_DFLT;
    for (int round = 0; round < 4; round++) begin
      for (int delay = 0; delay <= 6; delay++) begin
        next              = (current == ETH_PROBE_DFLT) ? PROBE_TYPE_OTHER : ETH_PROBE_DFLT;
        edge_windows      = 0;
        edge_verdicts     = 0;
        edge_good         = 0;
        edge_pwords       = 0;
        edge_eofs         = 0;
        edge_accept_cycle = -1;
        edge_change_cycle = -1;
        edge_type_seen    = current;
        edge_watch        = 1;

        // The start word is driven at the next port edge
        repeat ($urandom_range(3, 0)) @(posedge clk_core);
        @(negedge clk_port);
        send_frame(EDGE_LENGTH, current);
        @(posedge clk_port);
        repeat (delay) @(posedge clk_port);
        reg_write(R_CONTROL, 32'h2);
        reg_write(R_PROBE_TYPE, 32'(next));
        reg_write(R_CONTROL, 32'h3);
        while (stim.q.size() != 0) @(posedge clk_port);
        repeat (300) @(posedge clk_port);
        edge_watch = 0;

        if (edge_windows == 0) begin
          refused++;
          if (edge_verdicts != 0 || edge_pwords != 0)
            fail($sformatf("delay %0d: refused frame left %0d verdicts and %0d probe words",
                           delay, edge_verdicts, edge_pwords));
        end else begin
          accepted++;
          if (edge_change_cycle >= 0 && edge_change_cycle - edge_accept_cycle <= 4) close++;
          if (edge_windows != 1 || edge_verdicts != 1 || edge_good != 1)
            fail($sformatf("delay %0d: %0d windows, %0d verdicts, %0d good, expected one each",
                           delay, edge_windows, edge_verdicts, edge_good));
          if (edge_pwords != EDGE_WORDS || edge_eofs != 1)
            fail($sformatf(
                 "delay %0d: %0d probe words with %0d ends, expected %0d and 1 for EtherType %h",
                 delay, edge_pwords, edge_eofs, EDGE_WORDS, current));
        end
        current = next;
      end
    end
    $display("probe EtherType edge: %0d accepted (%0d with the change within 4 port cycles), %0d refused",
             accepted, close, refused);
    if (close == 0) fail("no accepted frame saw the change reach the port before its second word");
    if (refused == 0) fail("the sweep refused no frame, so it did not reach the RX_ENABLE edge");

    // Back in the model: the accepted frames advanced the tag and counters
    reg_read(R_FRAMES_LO, frames_after);
    if (frames_after - frames != accepted)
      fail($sformatf("FRAMES +%0d over the sweep, %0d frames accepted", frames_after - frames,
                     accepted));
    m_tag = m_tag + 8'(accepted);
    m_counts.frames += accepted;
    m_counts.good += accepted;
    m_counts.bytes += accepted * EDGE_LENGTH;
    m_probe_type = current;
    model_hold = 1'b0;
    checking = 1;
    restart_accounting();

    // The frames after the sweep are judged with the EtherType last written
    for (int i = 0; i < 10; i++) begin
      send_frame($urandom_range(300, 64), ($urandom_range(1, 0) != 0) ? current : ETH_IPV4);
    end
    finish_run();
  endtask

  // Core reset alone with entries in the frame-record FIFO
  task automatic run_core_reset();
    logic [31:0] rdata;
    logic        error;
    int          occupancy;
    sync_port(8'd30);
    win_ready_pct = 0;
    for (int i = 0; i < 8; i++) send_frame(64, ETH_IPV4);
    send_frame(600, ETH_PROBE_DFLT);
    repeat (150) @(posedge clk_port);
    occupancy = int'(u_dut.u_admit.level);
    if (occupancy == 0) fail("no entries in flight before the core reset");
    $display("core reset with %0d entries in the frame-record FIFO", occupancy);
    checking = 0;
    stim.q.delete();
    @(posedge clk_core);
    rst_core_n <= 1'b0;
    repeat (12) @(posedge clk_core);
    model_reset();
    exp_win_q.delete();
    exp_vrd_q.delete();
    exp_pword_q.delete();
    exp_gap_dont_care_q.delete();
    got_win_q.delete();
    got_pword_q.delete();
    m_counts          = '{default: 0};
    windows_accepted  = 0;
    verdicts_received = 0;
    flush_expected    = 0;
    win_ready_pct     = 100;
    // First core cycle after the release: a register read
    rst_core_n <= 1'b1;
    checking = 1;
    reg_access(0, R_CONTROL, 0, rdata, error);
    if (error || rdata != 32'h3)
      fail($sformatf("CONTROL after core reset %h error %0d", rdata, error));
    send_frame(64, ETH_IPV4);
    m_gap_dont_care = 1;
    reg_read(R_FRAMES_LO, rdata);
    repeat (30) @(posedge clk_port);
    for (int i = 0; i < 3; i++) send_frame(64, ETH_IPV4);
    while (stim.q.size() != 0) @(posedge clk_port);
    repeat (20) @(posedge clk_port);
    if (rdata != 0) fail("frame counter not cleared by the core reset");
    check_accounting();
    sync_port(8'd31);
    for (int i = 0; i < 40; i++) send_frame($urandom_range(200, 64), pick_type(30));
    finish_run(0);
  endtask

  // --------------------------------------------------------------------------
  // Status in the first core cycle after a port reset
  // --------------------------------------------------------------------------
  // A read accepted at the first core edge after rst_port_n rises must show
  // the port in reset, not synchronized and not locked, and the counters as
  // they were. IN_RESET clears once the FIFOs accept, and SYNCED and LOCKED
  // return with the next SYNC.
  task automatic run_reset_status();
    logic [31:0] saved[COUNTER_WORDS];
    logic [31:0] value;
    logic        error;
    bit          arrived;
    int          guard;
    sync_port(8'd44);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 10; i++) send_frame($urandom_range(300, 64), pick_type(20));
      wait_drained();
      check_accounting();
      expect_reg(R_STATUS, 32'h5);
      read_counters(saved);

      model_hold = 1'b1;
      @(posedge clk_port);
      rst_port_n <= 1'b0;
      flush_expected = 1;
      @(posedge clk_port);
      model_reset();
      retract_windows  = exp_win_q.size();
      retract_verdicts = exp_vrd_q.size();
      retract_pwords   = exp_pword_q.size();
      model_hold = 1'b0;
      repeat ($urandom_range(20, 2)) @(posedge clk_port);
      repeat (round) @(posedge clk_core);
      @(posedge clk_core);
      rst_port_n <= 1'b1;
      reg_access(0, R_STATUS, 0, value, error);
      if (error || value != 32'h2)
        fail($sformatf("round %0d: STATUS %h error %0d in the first cycle after the release",
                       round, value, error));
      m_gap_dont_care = 1;

      guard = 0;
      while (port_in_reset && guard < 200) begin
        @(posedge clk_core);
        guard++;
      end
      repeat (2) @(posedge clk_core);
      expect_reg(R_STATUS, 32'h0);
      wait_flush(round + 1, arrived);
      expect_counters(saved, "a port reset");
      check_accounting();
      sync_port(8'(45 + round));
      repeat (20) @(posedge clk_core);
      expect_reg(R_STATUS, 32'h5);
    end
    for (int i = 0; i < 10; i++) send_frame($urandom_range(300, 64), pick_type(20));
    finish_run(0);
  endtask

  // --------------------------------------------------------------------------
  // Registers: reset values, errors, limits, clear and lock status
  // --------------------------------------------------------------------------
  int lock_changes = 0;
  always @(posedge clk_core) if (rst_core_n && lock_change) lock_changes++;

  task automatic expect_reg(int offset, logic [31:0] value);
    logic [31:0] rdata;
    reg_read(offset, rdata);
    if (rdata != value) fail($sformatf("register %h reads %h, expected %h", offset, rdata, value));
  endtask

  task automatic expect_error(bit write, int offset);
    logic [31:0] rdata;
    logic        error;
    reg_access(write, offset, 32'h1, rdata, error);
    if (!error) fail($sformatf("%s at %h gave no error", write ? "write" : "read", offset));
  endtask

  task automatic run_regs();
    expect_reg(R_CONTROL, 32'h3);
    expect_reg(R_MAX_LENGTH, 32'd1518);
    expect_reg(R_PROBE_TYPE, 32'h88B5);
    expect_error(1, R_FRAMES_LO);
    expect_error(1, R_STATUS);
    expect_error(0, 'h3FC);
    expect_error(1, 'h010);
    expect_error(0, 'h2000);
    expect_error(1, 'h8000);
    expect_error(0, 'hE008);
    reg_write(R_CONTROL, 32'h0);
    reg_write(R_MAX_LENGTH, 32'd20000);
    expect_reg(R_MAX_LENGTH, 32'd9216);
    // Bits above the field count in the limit
    reg_write(R_MAX_LENGTH, 32'h0001_0005);
    expect_reg(R_MAX_LENGTH, 32'd9216);
    reg_write(R_MAX_LENGTH, 32'd9217);
    expect_reg(R_MAX_LENGTH, 32'd9216);
    reg_write(R_MAX_LENGTH, 32'd9215);
    expect_reg(R_MAX_LENGTH, 32'd9215);
    reg_write(R_MAX_LENGTH, 32'd1518);
    reg_write(R_PROBE_TYPE, 32'h1234);
    expect_reg(R_PROBE_TYPE, 32'h1234);
    reg_write(R_PROBE_TYPE, 32'h88B5);
    reg_write(R_CONTROL, 32'h3);
    expect_reg(R_CONTROL, 32'h3);
    while (port_in_reset) @(posedge clk_core);
    expect_reg(R_STATUS, 32'h0);
    sync_port(8'd7);
    repeat (20) @(posedge clk_core);
    expect_reg(R_STATUS, 32'h5);
    if (!locked || lock_changes != 1) fail($sformatf("locked %0d after %0d changes", locked, lock_changes));
    for (int i = 0; i < 50; i++) send_frame($urandom_range(300, 64), pick_type(30), $urandom_range(3, 0) != 0);
    finish_run();
    check_accounting();
    // Clear: every counter reads zero, the model starts again
    reg_write(R_CONTROL, 32'h103);
    expect_reg(R_CONTROL, 32'h3);
    m_counts = '{default: 0};
    check_counters();
    restart_accounting();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  task automatic run_scenario(string name);
    case (name)
      "lanes":               run_lanes();
      "errors":              run_errors();
      "linerate":            run_linerate(64, 200, 6, 50, 1);
      "push_rate_65_123":    run_linerate(65, 123, 40, 100, 0);
      "marker":              run_marker();
      "marker_probe":        run_marker_probe();
      "marker_probe_cut":    run_marker_probe_cut();
      "backpressure":        run_backpressure();
      "barrier_stall":       run_barrier_stall();
      "long_stall":          run_long_stall();
      "commit_b2b":          run_commit_b2b();
      "marker_stall":        run_marker_stall();
      "cut_refusal":         run_cut_refusal();
      "tx":                  run_tx();
      "flush_token":         run_flush_token();
      "reset_around_commit": run_reset_around_commit();
      "reset_ready_window":  run_reset_ready_window();
      "reset_flush_hold":    run_reset_flush_hold();
      "core_reset":          run_core_reset();
      "reset_counters":      run_reset_counters();
      "reset_carry":         run_reset_carry();
      "rx_enable_traffic":   run_rx_enable_traffic();
      "regs":                run_regs();
      "window_edge":         run_window_edge();
      "preamble_cut_b2b":    run_preamble_cut_b2b();
      "marker_refused_start": run_marker_refused_start();
      "reset_status":        run_reset_status();
      "settings_in_frame":   run_settings_in_frame();
      "probe_type_edge":     run_probe_type_edge();
      default:               fail({"unknown scenario ", name});
    endcase
  endtask
