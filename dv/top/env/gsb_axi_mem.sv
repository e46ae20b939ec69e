// ============================================================================
// gsb_axi_mem.sv : AXI4 write-only memory model and protocol checker
// ============================================================================

class gsb_axi_burst;
  int             id;
  longint         addr;
  int             beats;
  logic   [127:0] data       [$];
  logic   [  1:0] resp;
  longint         aw_cycle;
  longint         last_cycle;
  longint         due_cycle;
  longint         resp_cycle;
  realtime        aw_time;
  realtime        resp_time;
  int             serial;
  bit             stray;
endclass

class gsb_axi_mem;
  localparam int BEAT_BYTES = 16;
  localparam int MAX_BEATS = 16;
  localparam int MAX_OUTSTANDING = 32;
  localparam int MAX_EARLY_BURSTS = 8;

  virtual gsb_axi_wr_if vif;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_valid_pct = 100;
  int latency_min = 4;  // core cycles from wlast to the response
  int latency_max = 4;
  bit reorder = 1;
  int error_pct = 0;
  int error_next = 0;  // the next n bursts get error_resp
  int error_id = -1;  // errors only on this ID, any ID when negative
  logic [1:0] error_resp = 2'b10;
  int stray_next = 0;  // responses to send on stray_id with no burst of it outstanding
  int stray_id = 3;
  int max_report = 20;

  // --------------------------------------------------------------------------
  // State and results
  // --------------------------------------------------------------------------

  logic [127:0] image[longint];
  gsb_axi_burst open_bursts[$];  // address seen, data not complete
  logic [129:0] early_beats[$];  // {wlast, wstrb set, wdata} taken ahead of every address
  gsb_axi_burst waiting[4][$];
  gsb_axi_burst done[$];
  gsb_axi_burst answering;
  int outstanding;
  int outstanding_peak;
  longint cycles_at_limit;
  int violations;
  int abandoned;
  int serial;
  longint cycle;
  longint beats;
  longint bursts;
  longint error_bursts;
  longint strays_sent;
  longint first_beat_cycle;
  longint last_beat_cycle;
  longint beats_in_window;
  longint early_bursts;

  // Previous cycle, for the stability rules
  protected bit aw_stall;
  protected bit w_stall;
  protected logic [78:0] aw_prev;
  protected logic [144:0] w_prev;
  protected int reset_cycles;

  function new(virtual gsb_axi_wr_if vif);
    this.vif = vif;
    first_beat_cycle = -1;
  endfunction

  function void violation(string msg);
    violations++;
    if (violations <= max_report) $display("[%0t] AXI4 memory: %s", $realtime, msg);
  endfunction

  function logic [78:0] aw_fields();
    return {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst};
  endfunction

  function int draw(int pct);
    return int'($urandom_range(99) < pct);
  endfunction

  // 16-byte word of the image, zero where never written
  function logic [127:0] word(longint addr);
    longint index = addr >>> 4;
    return image.exists(index) ? image[index] : '0;
  endfunction

  function logic [63:0] qword(longint addr);
    logic [127:0] w = word(addr);
    return addr[3] ? w[127:64] : w[63:0];
  endfunction

  // --------------------------------------------------------------------------
  // Address channel
  // --------------------------------------------------------------------------

  protected function void take_address();
    gsb_axi_burst b = new();
    longint       bytes;
    b.id       = int'(vif.awid);
    b.addr     = longint'(vif.awaddr);
    b.beats    = int'(vif.awlen) + 1;
    b.aw_cycle = cycle;
    b.aw_time  = $realtime;
    b.serial   = serial++;
    bytes      = longint'(b.beats) * BEAT_BYTES;
    if (vif.awburst !== 2'b01) violation($sformatf("awburst %0d, expected INCR", vif.awburst));
    if (vif.awsize !== 3'd4) violation($sformatf("awsize %0d, expected 16 bytes", vif.awsize));
    if (b.beats > MAX_BEATS) violation($sformatf("burst of %0d beats", b.beats));
    if (b.addr[3:0] != 0) violation($sformatf("address 0x%0h not beat aligned", b.addr));
    if ((b.addr & 4095) + bytes > 4096)
      violation($sformatf("burst at 0x%0h, %0d beats, crosses 4 KB", b.addr, b.beats));
    if ((b.addr & 255) + bytes > 256)
      violation($sformatf("burst at 0x%0h, %0d beats, crosses 256 bytes", b.addr, b.beats));
    outstanding++;
    if (outstanding > outstanding_peak) outstanding_peak = outstanding;
    if (outstanding > MAX_OUTSTANDING)
      violation($sformatf("%0d bursts outstanding, limit %0d", outstanding, MAX_OUTSTANDING));
    open_bursts.push_back(b);
    if (early_beats.size() != 0) early_bursts++;
    while (early_beats.size() != 0 && open_bursts.size() != 0) begin
      logic [129:0] beat;
      beat = early_beats.pop_front();
      add_beat(beat[127:0], beat[129], beat[128]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Data channel
  // --------------------------------------------------------------------------

  // A beat that finds no addressed burst short of data is held for the next
  // address. AXI4 lets data lead its address, and the beats keep their order.
  protected function void take_beat();
    beats++;
    beats_in_window++;
    if (first_beat_cycle < 0) first_beat_cycle = cycle;
    last_beat_cycle = cycle;
    if (open_bursts.size() == 0) begin
      int ahead = 0;
      early_beats.push_back({vif.wlast === 1'b1, vif.wstrb === '1, vif.wdata});
      foreach (early_beats[i]) ahead += int'(early_beats[i][129]);
      if (early_beats[$][129] == 1'b0) ahead++;
      if (ahead > MAX_EARLY_BURSTS)
        violation($sformatf("data of %0d bursts ahead of their addresses", ahead));
    end else begin
      add_beat(vif.wdata, vif.wlast === 1'b1, vif.wstrb === '1);
    end
  endfunction

  protected function void add_beat(logic [127:0] data, bit last, bit whole);
    gsb_axi_burst b = open_bursts[0];
    if (!whole) violation("wstrb not all ones, expected whole beats");
    b.data.push_back(data);
    if (b.data.size() == b.beats && !last)
      violation($sformatf("wlast missing on beat %0d of %0d", b.data.size(), b.beats));
    if (b.data.size() < b.beats && last)
      violation($sformatf("wlast on beat %0d of %0d", b.data.size(), b.beats));
    if (b.data.size() == b.beats) begin
      void'(open_bursts.pop_front());
      b.last_cycle = cycle;
      b.due_cycle  = cycle + longint'($urandom_range(latency_max, latency_min));
      b.resp       = 2'b00;
      if (error_id >= 0 && b.id != error_id) b.resp = 2'b00;
      else if (error_next > 0) begin
        error_next--;
        b.resp = error_resp;
      end else if (draw(error_pct)) b.resp = error_resp;
      waiting[b.id].push_back(b);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Response channel
  // --------------------------------------------------------------------------

  protected function void finish_response();
    gsb_axi_burst b = answering;
    b.resp_cycle = cycle;
    b.resp_time  = $realtime;
    answering    = null;
    if (b.stray) begin
      strays_sent++;
      done.push_back(b);
      return;
    end
    if (b.resp == 2'b00) foreach (b.data[i]) image[(b.addr>>>4)+i] = b.data[i];
    else error_bursts++;
    bursts++;
    outstanding--;
    done.push_back(b);
  endfunction

  // A stray response goes out only while no burst of its ID is in the
  // memory, so the master cannot pair it with a burst of its own.
  protected function bit stray_due();
    if (stray_next == 0 || waiting[stray_id].size() != 0 || early_beats.size() != 0) return 0;
    foreach (open_bursts[i]) if (open_bursts[i].id == stray_id) return 0;
    return 1;
  endfunction

  // Heads of the per-ID queues that are due; any of them may go first
  protected function void choose_response();
    int candidates  [$];
    int oldest = -1;
    for (int id = 0; id < 4; id++)
    if (waiting[id].size() != 0 && waiting[id][0].due_cycle <= cycle) begin
      candidates.push_back(id);
      if (oldest < 0 || waiting[id][0].serial < waiting[oldest][0].serial) oldest = id;
    end
    if (stray_due()) begin
      answering        = new();
      answering.id     = stray_id;
      answering.resp   = 2'b00;
      answering.stray  = 1;
      answering.serial = -1;
      stray_next--;
      return;
    end
    if (candidates.size() == 0 || !draw(b_valid_pct)) return;
    if (reorder) oldest = candidates[$urandom_range(candidates.size()-1)];
    answering = waiting[oldest].pop_front();
  endfunction

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // The interconnect side is reset with the master, so every burst in flight
  // is abandoned and counted.
  protected function void reset_state();
    abandoned += open_bursts.size();
    foreach (early_beats[i]) abandoned += int'(early_beats[i][129]);
    if (early_beats.size() != 0 && early_beats[$][129] == 1'b0) abandoned++;
    early_beats.delete();
    foreach (waiting[id]) abandoned += waiting[id].size();
    if (answering != null) abandoned++;
    open_bursts.delete();
    foreach (waiting[id]) waiting[id].delete();
    answering   = null;
    outstanding = 0;
    aw_stall    = 0;
    w_stall     = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle loop
  // --------------------------------------------------------------------------

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;

      if (vif.rst_n !== 1'b1) begin
        if (reset_cycles == 0) reset_state();
        if (reset_cycles > 1 && (vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0))
          violation("valid asserted in reset");
        reset_cycles++;
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.bvalid  <= 1'b0;
        continue;
      end
      reset_cycles = 0;

      // Stability of a stalled transfer
      if (aw_stall && vif.awvalid !== 1'b1) violation("awvalid dropped before awready");
      if (aw_stall && vif.awvalid === 1'b1 && aw_fields() !== aw_prev)
        violation("write address changed while stalled");
      if (w_stall && vif.wvalid !== 1'b1) violation("wvalid dropped before wready");
      if (w_stall && vif.wvalid === 1'b1 && {vif.wdata, vif.wlast, vif.wstrb} !== w_prev)
        violation("write data changed while stalled");

      // Handshakes of this edge. The response is taken ahead of the address,
      // so a burst accepted in the cycle of another's response does not count
      // one over the outstanding limit.
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && answering != null) finish_response();
      else if (vif.bvalid === 1'b1 && answering == null) violation("response without a burst");
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) take_address();
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) take_beat();
      if (outstanding == MAX_OUTSTANDING) cycles_at_limit++;

      aw_stall = vif.awvalid === 1'b1 && vif.awready !== 1'b1;
      w_stall  = vif.wvalid === 1'b1 && vif.wready !== 1'b1;
      aw_prev  = aw_fields();
      w_prev   = {vif.wdata, vif.wlast, vif.wstrb};

      // Next cycle's outputs
      if (answering == null) choose_response();
      vif.awready <= 1'(draw(aw_ready_pct));
      vif.wready  <= 1'(draw(w_ready_pct));
      vif.bvalid  <= answering != null;
      vif.bid     <= (answering != null) ? 2'(answering.id) : 2'd0;
      vif.bresp   <= (answering != null) ? answering.resp : 2'b00;
    end
  endtask
endclass
