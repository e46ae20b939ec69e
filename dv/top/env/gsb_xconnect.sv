// ============================================================================
// gsb_xconnect.sv : transmit-to-receive cross-connect model
// ============================================================================

class gsb_wire_frame;
  int source;
  int dest;
  int index;  // frame number on the source port, from 0
  bytes_t data;  // byte 0 to the last FCS byte, as delivered
  realtime sof_time;  // wire time of the start lane at the source
  realtime send_time;  // later send time of a held frame, 0 when not held
  int lane;
  bit code_error;
  bit bad_preamble;
  int error_bits[$];  // bit positions flipped, bit 8k+j is bit j of byte k
  bit duplicate;
  bit reordered;
  bit dropped;
  bit displaced;  // started late behind a held or duplicated frame
  gsb_frame rx;  // frame handed to the receive PCS

  // Cut-through state
  bytes_t capture;  // bytes as transmitted
  bytes_t line;  // bytes with the injected errors
  int count;  // bytes captured
  int released;  // bytes the receive side may send
  int scanned;  // payload bits covered by the random errors
  bit complete;
  gsb_wire_frame copies[$];  // duplicates that share this frame's bytes
endclass

// Receive frame that reads its bytes from a frame still being transmitted
class gsb_live_frame extends gsb_frame;
  gsb_wire_frame origin;
endclass

// ============================================================================
// Receive PCS for cross-connected ports
// ============================================================================

class gsb_xc_pcs extends gsb_pcs;
  int                      underruns;
  protected gsb_live_frame live;
  protected int            live_next;
  protected bit            live_error_sent;

  function new(virtual gsb_xgmii_if vif, int port, real period);
    super.new(vif, port, period);
  endfunction

  function bit active();
    return stream.size() != 0 || live != null;
  endfunction

  protected function void start_frame(gsb_frame f);
    gsb_live_frame l;
    if (!$cast(l, f)) begin
      load(f);
      return;
    end
    stream.push_back({1'b1, XGMII_START});
    for (int i = 0; i < 6; i++) stream.push_back({1'b0, PREAMBLE});
    stream.push_back({1'b0, SFD});
    live            = l;
    live_next       = 0;
    live_error_sent = 0;
  endfunction

  // A frame cut at its source ends with an error character before the
  // terminate, as the error block of a real PCS decodes.
  protected function logic [8:0] live_symbol();
    gsb_wire_frame w = live.origin;
    if (live_next < w.released) return {1'b0, w.line[live_next++]};
    if (w.complete && w.code_error && !live_error_sent) begin
      live_error_sent = 1;
      return {1'b1, XGMII_ERROR};
    end
    if (!w.complete) underruns++;
    live = null;
    return {1'b1, XGMII_TERM};
  endfunction

  // Frames may start in any lane, but never in a word that holds a
  // terminate, because no 64b/66b block carries both and the port discards
  // such a start.
  task run();
    logic    [63:0] data;
    logic    [ 7:0] ctrl;
    realtime        edge_time;
    bit             term_in_word;
    forever begin
      @(posedge vif.clk);
      if (sof_pending != null) begin
        sof_pending.sof_edge = $realtime;
        sof_pending.lane     = sof_lane;
        sof_pending.in_reset = !vif.rst_n;
        sof_pending          = null;
      end
      if (idle_check && vif.rst_n && (vif.txc !== 8'hFF || vif.txd !== {8{XGMII_IDLE}}))
        tx_errors++;
      edge_time = $realtime + period;
      term_in_word = 0;
      for (int lane = 0; lane < 8; lane++) begin
        logic [8:0] b;
        if (!active() && current != null) begin
          current.eof_time = edge_time;
          current = null;
          idle_count = 0;
        end
        if (!active() && queue.size() != 0 && !hold && !term_in_word &&
            idle_count >= queue[0].gap && queue[0].arrival <= edge_time + lane * period / 8.0) begin
          current = queue.pop_front();
          start_frame(current);
          current.sent = 1;
          sof_pending = current;
          sof_lane = lane;
          sent_frames.push_back(current);
        end
        if (stream.size() != 0) b = stream.pop_front();
        else if (live != null) b = live_symbol();
        else begin
          b = {1'b1, XGMII_IDLE};
          idle_count++;
        end
        if (b[8] && b[7:0] == XGMII_TERM) begin
          idle_count   = 1;
          term_in_word = 1;
        end
        data[8*lane+:8] = b[7:0];
        ctrl[lane] = b[8];
      end
      vif.rxd <= data;
      vif.rxc <= ctrl;
    end
  endtask
endclass

// ============================================================================
// Cross-connect
// ============================================================================

class gsb_xconnect;
  localparam int NUM_PORTS = 8;
  localparam int PAYLOAD_START = 32;
  localparam int FCS_BYTES = 4;
  localparam int MAX_BYTES = 9300;

  virtual gsb_xgmii_if tx_vif[NUM_PORTS];
  gsb_pcs rx_pcs[NUM_PORTS];
  real period[NUM_PORTS];

  // --------------------------------------------------------------------------
  // Settings per source port
  // --------------------------------------------------------------------------

  int dest[NUM_PORTS];  // -1 leaves the frames on the floor
  real delay[NUM_PORTS];  // ns from transmit SOF to receive SOF
  real bit_rate[NUM_PORTS];  // random errors per payload bit
  int rx_gap[NUM_PORTS];  // idle bytes the receive PCS keeps
  int drop_next[NUM_PORTS];
  int dup_next[NUM_PORTS];
  int swap_next[NUM_PORTS];  // hold a frame and send it after the next
  int hold_frames[NUM_PORTS];  // frames that pass a held frame, 0 acts as 1
  int planned[NUM_PORTS][int][$];  // frame index to bit positions

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------

  gsb_wire_frame sent[NUM_PORTS][$];  // as transmitted
  gsb_wire_frame delivered[NUM_PORTS][$];  // per receive port, in delivery order
  int tx_frames[NUM_PORTS];
  int tx_faults[NUM_PORTS];
  int injected[NUM_PORTS];
  int dropped[NUM_PORTS];
  int duplicated[NUM_PORTS];
  int swapped[NUM_PORTS];

  protected gsb_wire_frame held[NUM_PORTS];
  protected int held_left[NUM_PORTS];
  protected real next_error[NUM_PORTS];

  function new();
    foreach (dest[p]) begin
      dest[p]       = -1;
      delay[p]      = 100.0;
      bit_rate[p]   = 0.0;
      rx_gap[p]     = 5;
      next_error[p] = -1.0;
    end
  endfunction

  function void connect(int source, int sink, real delay_ns);
    dest[source]  = sink;
    delay[source] = delay_ns;
  endfunction

  // Flip bits of the frame that is index frames ahead of the next one
  function void plan_errors(int source, int ahead, int positions[$]);
    int index = tx_frames[source] + ahead;
    foreach (positions[i]) planned[source][index].push_back(positions[i]);
  endfunction

  // Bit position of bit j of payload word w
  static function int payload_bit(int word, int j);
    return 8 * PAYLOAD_START + 64 * word + j;
  endfunction

  // --------------------------------------------------------------------------
  // Transmit capture
  // --------------------------------------------------------------------------

  task run_port(int p);
    gsb_wire_frame f = null;
    int            preamble = 0;
    if (tx_vif[p] == null) return;
    forever begin
      @(posedge tx_vif[p].clk);
      if (tx_vif[p].rst_n !== 1'b1) begin
        if (f != null) finish(f, 1'b1);
        f = null;
        continue;
      end
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] b = tx_vif[p].txd[8*lane+:8];
        logic       c = tx_vif[p].txc[lane];
        if (f == null) begin
          if (c && b == XGMII_START) begin
            f = begin_frame(p, $realtime + real'(lane) * period[p] / 8.0, lane);
            preamble = 0;
          end else if (c && b != XGMII_IDLE || !c) tx_faults[p]++;
        end else if (preamble < 7) begin
          if (c || b != ((preamble == 6) ? SFD : PREAMBLE)) f.bad_preamble = 1;
          preamble++;
        end else if (c && b == XGMII_TERM) begin
          finish(f, 1'b0);
          f = null;
        end else if (c) begin
          finish(f, 1'b1);
          f = null;
        end else if (f.count < MAX_BYTES) begin
          f.capture[f.count++] = b;
          release_bytes(f, f.count - FCS_BYTES);
        end
      end
    end
  endtask

  // One fork per port, spelled out because Verilator without optimization
  // hands the last copy of a loop variable to every forked thread
  task run();
    fork
      run_port(0);
      run_port(1);
      run_port(2);
      run_port(3);
      run_port(4);
      run_port(5);
      run_port(6);
      run_port(7);
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Faults
  // --------------------------------------------------------------------------

  protected function void flip(gsb_wire_frame f, int position);
    f.line[position/8] ^= 8'(1 << (position % 8));
    f.error_bits.push_back(position);
    injected[f.source]++;
  endfunction

  // Random errors over payload bits [from, to), by geometric gaps carried
  // from frame to frame of the source
  protected function void random_errors(gsb_wire_frame f, int from, int to);
    real p = bit_rate[f.source];
    if (p <= 0.0 || to <= from) return;
    if (next_error[f.source] < 0.0) next_error[f.source] = gap_draw(p);
    while (next_error[f.source] < real'(to - from)) begin
      flip(f, from + int'(next_error[f.source]));
      next_error[f.source] += 1.0 + gap_draw(p);
    end
    next_error[f.source] -= real'(to - from);
  endfunction

  protected function real gap_draw(real p);
    real u = (real'($urandom) + 1.0) / 4294967297.0;
    return $floor($ln(u) / $ln(1.0 - p));
  endfunction

  // Hand bytes below upto to the receive side. A byte is held back until
  // four more have arrived, because only then is it known not to be FCS,
  // which takes no random errors.
  protected function void release_bytes(gsb_wire_frame f, int upto);
    int from = f.released;
    int payload_end;
    if (upto <= from) return;
    for (int i = from; i < upto; i++) f.line[i] = f.capture[i];
    if (planned[f.source].exists(f.index))
      foreach (planned[f.source][f.index][i]) begin
        int position = planned[f.source][f.index][i];
        if (position >= 8 * from && position < 8 * upto) flip(f, position);
      end
    payload_end = f.complete ? 8 * (f.count - FCS_BYTES) : 8 * upto;
    if (payload_end > f.scanned) begin
      int start = (f.scanned > 8 * PAYLOAD_START) ? f.scanned : 8 * PAYLOAD_START;
      random_errors(f, start, payload_end);
      f.scanned = payload_end;
    end
    f.released = upto;
  endfunction

  // --------------------------------------------------------------------------
  // Delivery
  // --------------------------------------------------------------------------

  protected function gsb_wire_frame begin_frame(int s, realtime sof_time, int lane);
    gsb_wire_frame w = new();
    w.source   = s;
    w.index    = tx_frames[s]++;
    w.sof_time = sof_time;
    w.lane     = lane;
    w.capture  = new[MAX_BYTES];
    w.line     = new[MAX_BYTES];
    w.dest     = dest[s];
    w.scanned  = 0;
    if (w.dest < 0) return w;

    if (drop_next[s] > 0) begin
      drop_next[s]--;
      dropped[s]++;
      w.dropped = 1;
      return w;
    end

    if (swap_next[s] > 0 && held[s] == null) begin
      swap_next[s]--;
      swapped[s]++;
      w.reordered = 1;
      held[s] = w;
      held_left[s] = (hold_frames[s] > 1) ? hold_frames[s] : 1;
      return w;
    end
    deliver(w, 0);
    if (held[s] != null && --held_left[s] == 0) begin
      held[s].send_time = w.sof_time;
      deliver(held[s], 0);
      held[s] = null;
    end
    if (dup_next[s] > 0) begin
      dup_next[s]--;
      duplicated[s]++;
      deliver(w, 1);
    end
    return w;
  endfunction

  protected function void deliver(gsb_wire_frame w, bit copy);
    gsb_live_frame f = new();
    gsb_wire_frame d = w;
    if (copy) begin
      d = new();
      d.source = w.source;
      d.dest = w.dest;
      d.index = w.index;
      d.sof_time = w.sof_time;
      d.send_time = w.send_time;
      d.lane = w.lane;
      d.duplicate = 1;
      w.copies.push_back(d);
    end
    f.origin = w;
    if (w.complete) begin
      f.data   = w.data;
      f.length = w.count;
    end
    f.err     = ERR_NONE;
    f.gap     = rx_gap[d.source];
    f.arrival = ((d.send_time > 0) ? d.send_time : d.sof_time) + delay[d.source];
    d.rx      = f;
    rx_pcs[d.dest].push(f);
    delivered[d.dest].push_back(d);
  endfunction

  // End of a frame at the source. A frame ended by a control character other
  // than terminate, or by a reset of its port, is marked as a code error.
  protected function void finish(gsb_wire_frame w, bit cut);
    gsb_wire_frame copy = new();
    w.code_error = cut;
    w.complete   = 1;
    release_bytes(w, w.count);
    w.data = new[w.count];
    foreach (w.data[i]) w.data[i] = w.line[i];
    foreach (w.copies[i]) begin
      w.copies[i].data         = w.data;
      w.copies[i].error_bits   = w.error_bits;
      w.copies[i].code_error   = w.code_error;
      w.copies[i].bad_preamble = w.bad_preamble;
    end
    if (w.rx != null) begin
      w.rx.data   = w.data;
      w.rx.length = w.count;
    end
    if (planned[w.source].exists(w.index)) planned[w.source].delete(w.index);

    copy.source = w.source;
    copy.index  = w.index;
    copy.data   = new[w.count];
    foreach (copy.data[i]) copy.data[i] = w.capture[i];
    copy.sof_time = w.sof_time;
    copy.lane = w.lane;
    copy.code_error = w.code_error;
    copy.bad_preamble = w.bad_preamble;
    sent[w.source].push_back(copy);

    w.capture = new[0];
    w.line    = w.data;
  endfunction
endclass
