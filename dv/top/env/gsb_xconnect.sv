// ============================================================================
// gsb_xconnect.sv : transmit-to-receive cross-connect model
// ============================================================================

class gsb_wire_frame;
  int source;
  int dest;
  int index;  // frame number on the source port, from 0
  bytes_t data;  // byte 0 to the last FCS byte
  realtime sof_time;  // wire time of the start lane at the source
  realtime send_time;  // later send time of a held frame, 0 when not held
  int lane;
  bit code_error;
  bit bad_preamble;
  int error_bits[$];  // bit positions flipped, bit 8k+j is bit j of byte k
  bit duplicate;
  bit reordered;
  bit dropped;
  gsb_frame rx;  // frame handed to the receive PCS
endclass

class gsb_xconnect;
  localparam int NUM_PORTS = 8;
  localparam int PAYLOAD_START = 32;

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
    bytes_t        bytes;
    int            count = 0;
    int            preamble = 0;
    if (tx_vif[p] == null) return;
    forever begin
      @(posedge tx_vif[p].clk);
      if (tx_vif[p].rst_n !== 1'b1) begin
        if (f != null) cut_frame(f, bytes, count);
        f = null;
        continue;
      end
      for (int lane = 0; lane < 8; lane++) begin
        logic [7:0] b = tx_vif[p].txd[8*lane+:8];
        logic       c = tx_vif[p].txc[lane];
        if (f == null) begin
          if (c && b == XGMII_START) begin
            f          = new();
            f.source   = p;
            f.sof_time = $realtime + real'(lane) * period[p] / 8.0;
            f.lane     = lane;
            preamble   = 0;
            bytes      = new[9300];
            count      = 0;
          end else if (c && b != XGMII_IDLE || !c) tx_faults[p]++;
        end else if (preamble < 7) begin
          if (c || b != ((preamble == 6) ? SFD : PREAMBLE)) f.bad_preamble = 1;
          preamble++;
        end else if (c && b == XGMII_TERM) begin
          f.data = new[count];
          for (int i = 0; i < count; i++) f.data[i] = bytes[i];
          finish(f);
          f = null;
        end else if (c) begin
          cut_frame(f, bytes, count);
          f = null;
        end else if (count < bytes.size()) bytes[count++] = b;
      end
    end
  endtask

  // A frame ended by a control character other than terminate, or by a reset
  // of its port, is passed on with the bytes sent so far and a terminate, so
  // the receiver sees a bad FCS where a real PCS would send an error block.
  protected function void cut_frame(gsb_wire_frame f, const ref bytes_t bytes, input int count);
    f.data = new[count];
    for (int i = 0; i < count; i++) f.data[i] = bytes[i];
    f.code_error = 1;
    finish(f);
  endfunction

  task run();
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      fork
        run_port(port);
      join_none
    end
  endtask

  // --------------------------------------------------------------------------
  // Faults and delivery
  // --------------------------------------------------------------------------

  protected function void flip(gsb_wire_frame f, int position);
    if (position < 0 || position >= 8 * f.data.size()) return;
    f.data[position/8] ^= 8'(1 << (position % 8));
    f.error_bits.push_back(position);
    injected[f.source]++;
  endfunction

  // Random errors over the payload at the programmed rate, by geometric gaps
  protected function void random_errors(gsb_wire_frame f);
    int  first = 8 * PAYLOAD_START;
    int  last = 8 * (f.data.size() - 4);
    real p = bit_rate[f.source];
    if (p <= 0.0 || last <= first) return;
    if (next_error[f.source] < 0.0) next_error[f.source] = gap_draw(p);
    while (next_error[f.source] < real'(last - first)) begin
      flip(f, first + int'(next_error[f.source]));
      next_error[f.source] += 1.0 + gap_draw(p);
    end
    next_error[f.source] -= real'(last - first);
  endfunction

  protected function real gap_draw(real p);
    real u = (real'($urandom) + 1.0) / 4294967297.0;
    return $floor($ln(u) / $ln(1.0 - p));
  endfunction

  protected function void deliver(gsb_wire_frame w, int copy);
    gsb_frame f = new();
    gsb_wire_frame d = w;
    if (copy != 0) begin
      d = new();
      d.source = w.source;
      d.dest = w.dest;
      d.index = w.index;
      d.data = w.data;
      d.sof_time = w.sof_time;
      d.send_time = w.send_time;
      d.lane = w.lane;
      d.error_bits = w.error_bits;
      d.duplicate = 1;
    end
    f.data = new[d.data.size()];
    foreach (d.data[i]) f.data[i] = d.data[i];
    f.length  = d.data.size();
    f.err     = ERR_NONE;
    f.gap     = rx_gap[d.source];
    f.arrival = ((d.send_time > 0) ? d.send_time : d.sof_time) + delay[d.source];
    d.rx      = f;
    rx_pcs[d.dest].push(f);
    delivered[d.dest].push_back(d);
  endfunction

  protected function void finish(gsb_wire_frame w);
    int s = w.source;
    gsb_wire_frame copy = new();
    w.index = tx_frames[s]++;
    copy.source = s;
    copy.index = w.index;
    copy.data = w.data;
    copy.sof_time = w.sof_time;
    copy.lane = w.lane;
    copy.code_error = w.code_error;
    copy.bad_preamble = w.bad_preamble;
    sent[s].push_back(copy);
    if (dest[s] < 0) return;
    w.dest = dest[s];

    if (drop_next[s] > 0) begin
      drop_next[s]--;
      dropped[s]++;
      w.dropped = 1;
      return;
    end

    if (planned[s].exists(w.index)) begin
      foreach (planned[s][w.index][i]) flip(w, planned[s][w.index][i]);
      planned[s].delete(w.index);
    end
    random_errors(w);

    if (swap_next[s] > 0 && held[s] == null) begin
      swap_next[s]--;
      swapped[s]++;
      w.reordered = 1;
      held[s] = w;
      return;
    end
    deliver(w, 0);
    if (held[s] != null) begin
      held[s].send_time = w.sof_time;
      deliver(held[s], 0);
      held[s] = null;
    end
    if (dup_next[s] > 0) begin
      dup_next[s]--;
      duplicated[s]++;
      deliver(w, 1);
    end
  endfunction
endclass
