// ============================================================================
// gsb_io_model.sv : probe generator and checker reference models
// ============================================================================

// ----------------------------------------------------------------------------
// PRBS, bit-serial from the O.150 recurrences
// ----------------------------------------------------------------------------

class gsb_prbs;
  int                  order;
  int                  tap;
  protected bit [30:0] history;  // bit 0 is the latest bit

  function new(int kind = 31);
    set_kind(kind);
  endfunction

  // PRBS7 x^7+x^6+1, PRBS15 x^15+x^14+1, PRBS23 x^23+x^18+1, PRBS31 x^31+x^28+1
  function void set_kind(int kind);
    case (kind)
      7: begin
        order = 7;
        tap   = 6;
      end
      15: begin
        order = 15;
        tap   = 14;
      end
      23: begin
        order = 23;
        tap   = 18;
      end
      default: begin
        order = 31;
        tap   = 28;
      end
    endcase
  endfunction

  function bit next_bit();
    bit b = history[order-1] ^ history[tap-1];
    history = {history[29:0], b};
    return b;
  endfunction

  function logic [63:0] next_word();
    for (int i = 0; i < 64; i++) next_word[i] = next_bit();
  endfunction

  // Load the history from a received word, bit 0 first on the wire
  function void seed(logic [63:0] word);
    for (int i = 0; i < 64; i++) history = {history[29:0], word[i]};
  endfunction

  // Stream restart: the bits before b(0) are ones
  function void restart();
    history = '1;
  endfunction

  function void copy_from(gsb_prbs other);
    order   = other.order;
    tap     = other.tap;
    history = other.history;
  endfunction

  // A word follows the recurrence from its own first bits
  function bit consistent(logic [63:0] word);
    bit [63:0] w = word;
    for (int i = order; i < 64; i++) if (w[i] != (w[i-order] ^ w[i-tap])) return 0;
    return 1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Probe frame fields
// ----------------------------------------------------------------------------

class gsb_probe_fields;
  int            ethertype;
  int            stream_byte;
  int            flags;
  longint        seq;
  logic   [63:0] tx_time;  // ns[47:0] then fraction[15:0]
  logic   [31:0] reserved;
  int            payload_bytes;
  int            words;

  function new(const ref bytes_t d);
    ethertype   = (int'(d[12]) << 8) | int'(d[13]);
    stream_byte = d[14];
    flags       = d[15];
    seq         = 0;
    tx_time     = '0;
    reserved    = '0;
    for (int i = 16; i < 20; i++) seq = (seq << 8) | longint'(d[i]);
    for (int i = 20; i < 28; i++) tx_time = {tx_time[55:0], d[i]};
    for (int i = 28; i < 32; i++) reserved = {reserved[23:0], d[i]};
    payload_bytes = d.size() - 36;
    words         = (payload_bytes + 7) / 8;
  endfunction

  function int stream();
    return stream_byte & 7;
  endfunction

  // Payload word w, byte 32 + 8w in bits 7:0, with its valid bit count
  static function logic [63:0] word(const ref bytes_t d, input int w, output int valid);
    int last = d.size() - 4;
    word  = '0;
    valid = 0;
    for (int i = 0; i < 8; i++)
    if (32 + 8 * w + i < last) begin
      word[8*i+:8] = d[32+8*w+i];
      valid += 8;
    end
  endfunction

  // t16 of the transmit time, modulo 2^32
  function longint tx_t16();
    return longint'(tx_time >> 12) & 64'hFFFF_FFFF;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Generator model: one per transmitting lane, checks the frames on the wire
// ----------------------------------------------------------------------------

class gsb_probe_tx_model;
  int      port;
  int      stream;
  int      length;
  int      kind;
  int      ethertype;
  gsb_prbs prbs;
  bit      seeded;
  bit      have_seq;
  longint  last_seq;
  int      frames;
  int      cut_frames;
  int      errors;
  int      max_report  = 10;

  function new(int port, int stream, int length, int kind, int ethertype = 'h88B5);
    this.port      = port;
    this.stream    = stream;
    this.length    = length;
    this.kind      = kind;
    this.ethertype = ethertype;
    prbs           = new(kind);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_report) $display("[%0t] probe tx port %0d: %s", $realtime, port, msg);
  endfunction

  // Sequence and PRBS restart, for a commit or reset that restarts the lane
  function void restart();
    prbs.restart();
    seeded   = 1;
    have_seq = 1;
    last_seq = 64'hFFFF_FFFF;
  endfunction

  // A frame cut by a reset keeps its sequence number, and the next frame does
  // not continue its payload
  function void check_cut(const ref bytes_t d);
    gsb_probe_fields h;
    cut_frames++;
    if (d.size() < 20) return;
    h        = new(d);
    have_seq = 1;
    last_seq = h.seq;
    seeded   = 0;
  endfunction

  function void check(const ref bytes_t d);
    gsb_probe_fields        h = new(d);
    int                     valid = 0;
    logic            [63:0] got;
    logic            [63:0] want;
    frames++;
    if (length > 0 && d.size() != length)
      fail($sformatf("length %0d, programmed %0d", d.size(), length));
    if (crc32(d, d.size() - 4) != {d[d.size()-1], d[d.size()-2], d[d.size()-3], d[d.size()-4]})
      fail("FCS does not match");
    if (h.ethertype != ethertype) fail($sformatf("EtherType 0x%04h", h.ethertype));
    if (h.stream_byte != stream)
      fail($sformatf("stream byte 0x%02h, stream %0d", h.stream_byte, stream));
    if ((h.flags & 'hF8) != 0) fail($sformatf("flags 0x%02h", h.flags));
    if (h.reserved != 0) fail("bytes 28 to 31 not zero");
    if (have_seq && h.seq != ((last_seq + 1) & 64'hFFFF_FFFF))
      fail($sformatf("sequence %0d after %0d", h.seq, last_seq));
    have_seq = 1;
    last_seq = h.seq;
    for (int w = 0; w < h.words; w++) begin
      got = gsb_probe_fields::word(d, w, valid);
      if (!seeded) begin
        if (valid < 64) continue;
        if (!prbs.consistent(got)) fail("first payload word is not a PRBS run");
        prbs.seed(got);
        seeded = 1;
        continue;
      end
      want = prbs.next_word();
      if (valid < 64) want &= (64'h1 << valid) - 1;
      if (got != want)
        fail($sformatf("seq %0d word %0d: 0x%016h, PRBS%0d gives 0x%016h", h.seq, w, got, kind, want
             ));
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Checker model, sequence part per stream
// ----------------------------------------------------------------------------

class gsb_seq_model;
  bit            started;
  longint        expected;
  bit     [63:0] window;  // bit i set when expected - 1 - i was seen
  longint        received;
  longint        lost;
  longint        duplicates;
  longint        reordered;
  longint        late;
  longint        bad;

  function void restart();
    started = 0;
  endfunction

  function void take(longint seq, bit good);
    longint d;
    longint k;
    if (!good) begin
      bad++;
      return;
    end
    received++;
    if (!started) begin
      started  = 1;
      expected = (seq + 1) & 64'hFFFF_FFFF;
      window   = 64'h1;
      return;
    end
    d = (seq - expected) & 64'hFFFF_FFFF;
    k = (expected - seq) & 64'hFFFF_FFFF;
    if (d < 64'h8000_0000) begin
      lost += d;
      window   = (d >= 63) ? 64'h1 : ((window << (d + 1)) | 64'h1);
      expected = (seq + 1) & 64'hFFFF_FFFF;
    end else if (k <= 64) begin
      if (window[k-1]) duplicates++;
      else begin
        reordered++;
        window[k-1] = 1'b1;
      end
    end else late++;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Checker model, PRBS lane per receive port
// ----------------------------------------------------------------------------

class gsb_prbs_lane_model;
  int           kind;
  int           lock_run           = 8;
  int           lock_window        = 64;
  int           threshold          = 8;

  // Chain, match and lock state
  gsb_prbs      cont;
  gsb_prbs      reference;
  bit           chain;
  bit           cont_valid;
  bit           last_match;
  bit           locked;
  int           run;
  int           match_run;
  int           window_words;
  int           window_errors;
  int           last_stream;
  longint       last_seq;

  // Lock settings written while the next frame arrives, by first payload word
  typedef struct {
    int word;
    int run_words;
    int window_words;
    int error_bits;
  } lock_step_t;
  lock_step_t   steps         [$];

  // Lock changes of the last frame, by payload word
  int           change_word   [$];
  bit           change_locked [$];
  protected int word_index;

  // Counters
  longint       checked_bits;
  longint       error_bits;
  longint       unlocked_bits;
  longint       lock_gains;
  longint       lock_losses;
  longint       frames;
  longint       misrouted;
  longint       reseeds;

  function new(int kind = 31);
    this.kind   = kind;
    cont        = new(kind);
    reference   = new(kind);
    last_stream = -1;
  endfunction

  // LOCK_RUN and LOCK_WINDOW of 0 act as 1
  function void set_lock(int run_words, int window_words, int error_bits);
    lock_run    = (run_words == 0) ? 1 : run_words;
    lock_window = (window_words == 0) ? 1 : window_words;
    threshold   = error_bits;
  endfunction

  // Port reset: the next checked frame starts a new chain
  function void cut();
    chain = 0;
  endfunction

  function void take_word(logic [63:0] got, int valid);
    logic [63:0] mask = (valid >= 64) ? '1 : ((64'h1 << valid) - 1);
    logic [63:0] expected = '0;
    logic [63:0] ref_word = reference.next_word();
    bit          match = 0;
    int          errors = 0;
    // A partial word matches only after a matching word
    if (cont_valid) begin
      expected = cont.next_word();
      match    = ((got ^ expected) & mask) == 0 && (valid >= 64 || last_match);
    end

    if (locked) begin
      errors = $countones((got ^ ref_word) & mask);
      checked_bits += valid;
      error_bits += errors;
      window_errors += errors;
      window_words++;
      if (window_errors > threshold) begin
        locked = 0;
        lock_losses++;
        note_change();
        run = 0;
      end else if (window_words >= lock_window) begin
        window_words  = 0;
        window_errors = 0;
      end
    end else begin
      unlocked_bits += valid;
      run = match ? run + 1 : 0;
      if (run >= lock_run) begin
        locked = 1;
        lock_gains++;
        note_change();
        window_words  = 0;
        window_errors = 0;
      end
    end

    match_run  = match ? match_run + 1 : 0;
    last_match = match;
    if (valid >= 64) begin
      cont.seed(got);
      cont_valid = 1;
    end
    if (match_run >= lock_run) reference.copy_from(cont);
  endfunction

  function void note_change();
    change_word.push_back(word_index);
    change_locked.push_back(locked);
  endfunction

  // One frame on the lane's port; bound says whether its stream is enabled
  // and bound to this port in the frame's generation
  function void take_frame(const ref bytes_t d, input bit bound, input bit code_error = 0);
    gsb_probe_fields        h;
    int                     valid = 0;
    logic            [63:0] word;
    change_word.delete();
    change_locked.delete();
    word_index = 0;
    if (d.size() < 20) return;
    if (!bound) begin
      misrouted++;
      return;
    end
    h = new(d);
    frames++;
    if (!chain || h.stream() != last_stream || h.seq != ((last_seq + 1) & 64'hFFFF_FFFF)) begin
      reseeds++;
      // The first payload word of the new chain decides the loss
      if (locked) begin
        locked = 0;
        lock_losses++;
        note_change();
      end
      run        = 0;
      match_run  = 0;
      last_match = 0;
      cont_valid = 0;
    end
    chain       = 1;
    last_stream = h.stream();
    last_seq    = h.seq;
    for (int w = 0; w < h.words; w++) begin
      while (steps.size() != 0 && steps[0].word <= w) begin
        set_lock(steps[0].run_words, steps[0].window_words, steps[0].error_bits);
        void'(steps.pop_front());
      end
      word       = gsb_probe_fields::word(d, w, valid);
      word_index = w;
      take_word(word, valid);
    end

    // Words may be missing after a frame that ended in a code error
    if (code_error) chain = 0;
  endfunction
endclass
