// ============================================================================
// gsb_tb_ingress.sv : record buffering at the longest legal waits
// ============================================================================

class gsb_ingress_test extends gsb_top_test;

  localparam logic [31:0] PORT_INGRESS_TRUNCATED = 32'h074;
  localparam logic [31:0] PORT_RECORD_PEAK = 32'h078;
  localparam int RECORD_FIFO_DEPTH = 128;
  localparam int JUMBO_BYTES = 9216;
  localparam int COMMITS_IN_A_ROW = 4;
  localparam real SMALL_NS = 84.0 * 0.32;
  localparam real JUMBO_NS = real'(JUMBO_BYTES + 20) * 0.32;

  int first_frame;
  int bursts;
  int bursts_in_jumbo;
  int longest_barrier;
  int refused;
  bit holds_allowed;
  bit jumbo_port      [NUM_PORTS_TB];

  function new(gsb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Setup
  // --------------------------------------------------------------------------

  // MAX_LENGTH is static, so the receiver is disabled around the write
  task automatic allow_jumbo(int port);
    logic [31:0] value = '0;
    env.bus.wr(reg_addr(GSB_PORT_BASE(port), GSB_PORT_CONTROL), GSB_PORT_CONTROL_TX_ENABLE);
    env.bus.wr(reg_addr(GSB_PORT_BASE(port), GSB_PORT_MAX_LENGTH), 32'(JUMBO_BYTES));
    env.bus.wr(reg_addr(GSB_PORT_BASE(port), GSB_PORT_CONTROL),
               GSB_PORT_CONTROL_TX_ENABLE | GSB_PORT_CONTROL_RX_ENABLE);
    env.bus.rd(reg_addr(GSB_PORT_BASE(port), GSB_PORT_MAX_LENGTH), value);
    if (value != 32'(JUMBO_BYTES))
      env.fail($sformatf(
               "port %0d: MAX_LENGTH reads %0d after writing %0d", port, value, JUMBO_BYTES));
    jumbo_port[port] = 1;
  endtask

  task automatic start_run();
    foreach (jumbo_port[p]) jumbo_port[p] = 0;
    bursts          = 0;
    bursts_in_jumbo = 0;
    longest_barrier = 0;
    refused         = 0;
    holds_allowed   = 0;
    env.bring_up(156);
  endtask

  task automatic start_counting();
    env.clear_counters();
    first_frame = env.frames.size();
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------

  // Jumbo ticks on 0 and 2, 64-byte ticks on 1 and 3, orders on 4 to 7 with
  // jumbo orders on 5, every port back to back at the minimum gap
  task automatic jumbo_traffic(realtime duration, int order_miss_pct = 10);
    realtime t0 = $realtime + 100.0;
    int      small_count = int'(duration / SMALL_NS);
    int      jumbo_count = int'(duration / JUMBO_NS) + 1;
    int      numbers1                                    [$];
    int      numbers2                                    [$];

    // Feed ports
    for (int i = 0; i < jumbo_count; i++) begin
      env.send(0, env.make_frame("tick_v4", env.next_number++, ERR_NONE, JUMBO_BYTES), t0);
      env.send(2, env.make_frame("tick_all_v4", env.next_number++, ERR_NONE, JUMBO_BYTES), t0);
    end
    for (int i = 0; i < small_count; i++) begin
      int n1 = env.next_number++;
      int n2 = env.next_number++;
      numbers1.push_back(n1);
      numbers2.push_back(n2);
      env.send(1, env.make_frame("tick_v4", n1), t0);
      env.send(3, env.make_frame("tick_all_v4", n2), t0);
    end

    // Order ports, each order for a 64-byte tick at least 300 ns older
    for (int p = 4; p < 8; p++) begin
      bit      jumbo = (p == 5);
      bit      all = (p >= 6);
      realtime period = jumbo ? JUMBO_NS : SMALL_NS;
      int      count = jumbo ? jumbo_count : small_count;
      for (int i = 0; i < count; i++) begin
        realtime at = t0 + 400.0 + i * period;
        int      index = int'($floor((at - t0 - 300.0) / SMALL_NS)) - $urandom_range(0, 40);
        int      number = 0;
        if (index < 0 || index >= small_count || $urandom_range(0, 99) < order_miss_pct)
          number = 900000 + env.next_number++;
        else number = all ? numbers2[index] : numbers1[index];
        env.send(p, env.make_frame(
                 all ? "order_all_v4" : "order_v4", number, ERR_NONE, jumbo ? JUMBO_BYTES : 0), at);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Commit bursts
  // --------------------------------------------------------------------------

  // Four COMMIT writes back to back, then the barrier span measured from the
  // first write to the last classifier copy
  task automatic commit_burst();
    logic    [31:0] count_before = '0;
    logic    [31:0] count_after = '0;
    logic    [31:0] status = '0;
    int             retries = env.overruns;
    realtime        start = 0;
    bit             in_jumbo = 0;
    string          note = "";
    int             span = 0;

    foreach (jumbo_port[p]) if (jumbo_port[p] && env.pcs[p].in_frame()) in_jumbo = 1;
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_COUNT), count_before);
    start = $realtime;
    repeat (COMMITS_IN_A_ROW) env.commit();

    // Barrier span
    for (int i = 0; i < 4000; i++) begin
      env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_STATUS), status);
      if (!status[0] && !status[3]) break;
    end
    span = int'(($realtime - start) / CORE_PERIOD);
    if (status[0] || status[3]) env.fail("commit burst: barriers did not complete");

    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_COUNT), count_after);
    if (count_after - count_before != COMMITS_IN_A_ROW)
      env.fail($sformatf(
               "commit burst: COMMIT_COUNT moved by %0d, expected %0d",
               count_after - count_before,
               COMMITS_IN_A_ROW
               ));
    // A jumbo frame keeps its generation live until its verdict, so a
    // commit can be held that long and the next COMMIT write refused
    refused += env.overruns - retries;
    if (env.overruns != retries && !holds_allowed)
      env.fail($sformatf(
               "commit burst: %0d COMMIT writes refused, the four were not back to back",
               env.overruns - retries
               ));

    bursts++;
    if (in_jumbo) bursts_in_jumbo++;
    if (span > longest_barrier) longest_barrier = span;
    if (in_jumbo) note = " jumbo in flight,";
    $display(
        "commit burst %0d at %.1f ns: generation %0d,%s %0d writes refused, barriers done within %0d core cycles",
        bursts, start, env.generation, note, env.overruns - retries, span);
  endtask

  // Commit bursts until the traffic nears its end
  task automatic commit_bursts(realtime stop, int spacing);
    repeat (1500) @(posedge env.ctl.clk_core);
    while ($realtime < stop) begin
      commit_burst();
      repeat (spacing) @(posedge env.ctl.clk_core);
    end
  endtask

  // --------------------------------------------------------------------------
  // Port counters
  // --------------------------------------------------------------------------

  task automatic check_ports(string label);
    logic   [63:0] frames = '0;
    logic   [63:0] good = '0;
    logic   [63:0] bytes = '0;
    logic   [31:0] overruns = '0;
    logic   [31:0] truncated = '0;
    logic   [31:0] peak = '0;
    longint        sent_frames;
    longint        sent_good;
    longint        sent_bytes;

    $display("%s: port  frames  good    bytes      overruns  truncated  record peak (depth %0d)",
             label, RECORD_FIFO_DEPTH);
    for (int p = 0; p < env.num_ports; p++) begin
      sent_frames = 0;
      sent_good   = 0;
      sent_bytes  = 0;
      for (int i = first_frame; i < env.frames.size(); i++)
      if (env.frames[i].port == p && env.frames[i].sent) begin
        sent_frames++;
        sent_bytes += longint'(env.frames[i].length);
        if (env.frames[i].expected_good()) sent_good++;
      end

      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_FRAMES_LO), frames);
      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_GOOD_FRAMES_LO), good);
      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_BYTES_LO), bytes);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_INGRESS_OVERRUNS), overruns);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), PORT_INGRESS_TRUNCATED), truncated);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), PORT_RECORD_PEAK), peak);
      $display("%s: %4d  %6d  %6d  %9d  %8d  %9d  %4d", label, p, frames, good, bytes, overruns,
               truncated, peak[8:0]);

      if (overruns != 0) env.fail($sformatf("port %0d: INGRESS_OVERRUNS %0d", p, overruns));
      if (truncated != 0) env.fail($sformatf("port %0d: INGRESS_TRUNCATED %0d", p, truncated));
      if (frames != 64'(sent_frames))
        env.fail($sformatf("port %0d: FRAMES %0d, %0d sent", p, frames, sent_frames));
      if (good != 64'(sent_good))
        env.fail($sformatf("port %0d: GOOD_FRAMES %0d, %0d good frames sent", p, good, sent_good));
      if (bytes != 64'(sent_bytes))
        env.fail($sformatf("port %0d: BYTES %0d, %0d sent", p, bytes, sent_bytes));
      if (peak[8:0] == 0 && sent_frames != 0)
        env.fail($sformatf("port %0d: RECORD_PEAK 0 after %0d frames", p, sent_frames));
      if (int'(peak[8:0]) > RECORD_FIFO_DEPTH)
        env.fail($sformatf(
                 "port %0d: RECORD_PEAK %0d above the depth of %0d", p, peak[8:0], RECORD_FIFO_DEPTH
                 ));
      if (peak[31:9] != 0) env.fail($sformatf("port %0d: RECORD_PEAK unused bits set", p));
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------

  task automatic scenario_ingress_64();
    int traffic_ns = 14000;
    void'($value$plusargs("traffic_ns=%d", traffic_ns));
    start_run();
    start_counting();
    line_rate(real'(traffic_ns));
    commit_bursts($realtime + real'(traffic_ns) - 2000.0, 700);
    env.wait_sent();
    env.drain(6000);
    sb.check_all();
    check_ports("ingress_64");
    if (bursts < 4) env.fail($sformatf("only %0d commit bursts inside the traffic", bursts));
    $display("ingress_64: %0d bursts of %0d commits, longest barrier span %0d core cycles", bursts,
             COMMITS_IN_A_ROW, longest_barrier);
  endtask

  task automatic scenario_ingress_jumbo();
    int traffic_ns = 24000;
    void'($value$plusargs("traffic_ns=%d", traffic_ns));
    start_run();
    holds_allowed = 1;
    allow_jumbo(0);
    allow_jumbo(2);
    allow_jumbo(5);
    start_counting();
    jumbo_traffic(real'(traffic_ns));
    commit_bursts($realtime + real'(traffic_ns) - 3000.0, 700);
    env.wait_sent();
    env.drain(6000);
    sb.check_all();
    check_ports("ingress_jumbo");
    if (bursts < 4) env.fail($sformatf("only %0d commit bursts inside the traffic", bursts));
    if (bursts_in_jumbo == 0) env.fail("no commit burst fell while a jumbo frame was in flight");
    $display(
        "ingress_jumbo: %0d bursts of %0d commits, %0d with jumbo frames in flight, %0d COMMIT writes refused, longest barrier span %0d core cycles",
        bursts, COMMITS_IN_A_ROW, bursts_in_jumbo, refused, longest_barrier);
  endtask

  task run(string name);
    case (name)
      "ingress_64":    scenario_ingress_64();
      "ingress_jumbo": scenario_ingress_jumbo();
      default:         super.run(name);
    endcase
  endtask
endclass
