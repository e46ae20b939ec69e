// ============================================================================
// tb_probe_chk.sv : probe checker lanes, sequence part and registers
// ============================================================================

module tb_probe_chk
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG = GSB_CFG_SMALL
);

  timeunit 1ns; timeprecision 1ps;

  localparam int NP = CFG.num_ports;
  localparam int STREAMS = 1 << STREAM_W;  // stream numbers a frame can carry
  localparam int CONFIGURED = CFG.probe_streams;  // streams with settings and counters
  localparam int PEND_DEPTH = CFG.probe_pend_depth;
  localparam int WATCHDOG_CYCLES = 1000000;
  localparam int SOURCE_OPEN_MAX = 9;  // probe frames of a port the classifier can have open

  localparam logic [19:0] BASE = 20'hA0000;
  localparam logic [15:0] R_CONTROL = 16'h0000;
  localparam logic [15:0] R_STATUS = 16'h0004;
  localparam logic [15:0] R_LOCK_RUN = 16'h0008;
  localparam logic [15:0] R_LOCK_WINDOW = 16'h000C;
  localparam logic [15:0] R_LOCK_THRESHOLD = 16'h0010;
  localparam logic [15:0] R_STREAM_CNT = 16'h0100;
  localparam logic [15:0] R_LANE_CNT = 16'h0400;
  localparam logic [15:0] R_ACTIVE = 16'h1000;
  localparam logic [15:0] R_STREAM = 16'h8000;

  // Counter indexes as listed in the register section
  localparam int S_RECEIVED = 0;
  localparam int S_LOST = 1;
  localparam int S_DUPLICATE = 2;
  localparam int S_REORDERED = 3;
  localparam int S_LATE = 4;
  localparam int S_BAD = 5;
  localparam int S_FLUSHED = 6;
  localparam int S_NUM = 7;
  localparam int L_CHECKED = 0;
  localparam int L_ERRORS = 1;
  localparam int L_UNLOCKED = 2;
  localparam int L_GAINS = 3;
  localparam int L_LOSSES = 4;
  localparam int L_FRAMES = 5;
  localparam int L_MISROUTED = 6;
  localparam int L_RESEEDS = 7;
  localparam int L_NUM = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #1.0 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 40) $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display(
        "ERROR: watchdog expired, %0d descriptors and %0d verdicts queued, %0d of %0d sent, %0d samples due",
        desc_list.size(), verdicts_queued(), desc_sent, desc_queued, expected_samples.size());
    if (vrd_list.size() != 0)
      $display(
          "next verdict index %0d flush %0d port %0d",
          vrd_list[0].index,
          vrd_list[0].flush,
          vrd_list[0].port
      );
    if (desc_list.size() != 0)
      $display(
          "next descriptor index %0d port %0d flushes %0d/%0d ready %0d",
          desc_list[0].index,
          desc_list[0].port,
          desc_list[0].flushes_before,
          flushes_sent,
          pdesc_ready
      );
    $display("TEST FAILED");
    $finish;
  end

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  gsb_reg_req_t                    reg_req = '0;
  gsb_reg_rsp_t                    reg_rsp;
  gsb_commit_t                     commit = '0;
  logic            [    GEN_W-1:0] generation = '0;
  logic            [       NP-1:0] port_in_reset = '0;
  logic                            pdesc_valid = 1'b0;
  gsb_desc_t                       pdesc = '0;
  logic                            pdesc_ready;
  logic                            pvrd_valid = 1'b0;
  gsb_verdict_t                    pvrd = '0;
  logic                            pvrd_ready;
  logic                            pword_valid        [NP];
  gsb_probe_word_t                 pword              [NP];
  logic                            psmp_valid;
  gsb_sample_t                     psmp;
  logic                            psmp_ready = 1'b1;
  logic            [NUM_SLOTS-1:0] busy_slot;
  gsb_irq_src_t                    irq_src;

  gsb_probe_chk #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .commit       (commit),
      .generation   (generation),
      .port_in_reset(port_in_reset),
      .pdesc_valid  (pdesc_valid),
      .pdesc        (pdesc),
      .pdesc_ready  (pdesc_ready),
      .pvrd_valid   (pvrd_valid),
      .pvrd         (pvrd),
      .pvrd_ready   (pvrd_ready),
      .pword_valid  (pword_valid),
      .pword        (pword),
      .psmp_valid   (psmp_valid),
      .psmp         (psmp),
      .psmp_ready   (psmp_ready),
      .busy_slot    (busy_slot),
      .irq_src      (irq_src)
  );

  // --------------------------------------------------------------------------
  // Register access and commit
  // --------------------------------------------------------------------------
  task automatic reg_access(input bit write, input logic [15:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = BASE | 20'(offset);
    reg_req.wdata = data;
    while (!reg_rsp.ready) @(negedge clk);
    rdata   = reg_rsp.rdata;
    error   = reg_rsp.error;
    reg_req = '0;
  endtask

  task automatic reg_write(logic [15:0] offset, logic [31:0] data);
    logic [31:0] unused;
    bit error;
    reg_access(1'b1, offset, data, unused, error);
    check(!error, $sformatf("write 0x%04h answered with an error", offset));
  endtask

  task automatic reg_read(logic [15:0] offset, output logic [31:0] data);
    bit error;
    reg_access(1'b0, offset, '0, data, error);
    check(!error, $sformatf("read 0x%04h answered with an error", offset));
  endtask

  task automatic read_counter(logic [15:0] offset, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(offset, low);
    reg_read(offset + 16'h4, high);
    value = {high, low};
  endtask

  task automatic do_commit();
    int unsigned next_gen = int'(GEN_W'(generation + 1'b1));
    for (int s = 0; s < STREAMS; s++) begin
      gen_settings[next_gen].enable[s] = cfg_enable[s];
      gen_settings[next_gen].port[s]   = cfg_port[s];
    end
    @(negedge clk);
    commit.valid = 1'b1;
    commit.gen   = generation + 1'b1;
    @(negedge clk);
    commit.valid = 1'b0;
    generation   = generation + 1'b1;
  endtask

  // Stream settings as software programs them, mirrored for the models
  localparam int GENERATIONS = 1 << GEN_W;

  bit          cfg_enable[STREAMS];
  int unsigned cfg_port  [STREAMS];
  int unsigned cfg_order [STREAMS];

  // Settings committed for each generation
  typedef struct {
    bit          enable[STREAMS];
    int unsigned port[STREAMS];
  } gen_settings_t;

  gen_settings_t gen_settings[GENERATIONS];

  function automatic bit tracked_in(int unsigned gen, int unsigned stream, int unsigned port);
    return gen_settings[gen].enable[stream] && gen_settings[gen].port[stream] == port;
  endfunction

  // A stream number past the configured count has no register and is never
  // tracked or bound, so its frames stay untracked and misrouted
  task automatic set_stream(int stream, bit enable, int port, int order);
    logic [31:0] unused;
    bit          error;
    cfg_enable[stream] = enable && stream < CONFIGURED;
    cfg_port[stream]   = port;
    cfg_order[stream]  = order;
    if (stream < CONFIGURED) begin
      reg_write(R_STREAM + 16'(4 * stream), 32'(enable) | 32'(port << 4) | 32'(order << 8));
    end else begin
      reg_access(1'b1, R_STREAM + 16'(4 * stream), 32'(enable) | 32'(port << 4) | 32'(order << 8),
                 unused, error);
      check(error, $sformatf("write to STREAM of absent stream %0d must fail", stream));
    end
  endtask

  // --------------------------------------------------------------------------
  // PRBS, bit by bit from the polynomials
  // --------------------------------------------------------------------------
  // x^7 + x^6 + 1, x^15 + x^14 + 1, x^23 + x^18 + 1, x^31 + x^28 + 1
  function automatic int prbs_order(int order);
    return (order == 0) ? 7 : (order == 1) ? 15 : (order == 2) ? 23 : 31;
  endfunction

  function automatic int prbs_tap(int order);
    return (order == 0) ? 6 : (order == 1) ? 14 : (order == 2) ? 18 : 28;
  endfunction

  // The 64 bits that follow a 64-bit word, bit 0 first on the wire
  function automatic logic [63:0] continue_word(int order, logic [63:0] previous);
    logic [63:0] history;
    logic [63:0] result;
    logic        next_bit;
    for (int i = 0; i < 64; i++) history[i] = previous[63-i];  // history[k] is k+1 bits back
    for (int k = 0; k < 64; k++) begin
      next_bit  = history[prbs_order(order)-1] ^ history[prbs_tap(order)-1];
      result[k] = next_bit;
      history   = {history[62:0], next_bit};
    end
    return result;
  endfunction

  function automatic int popcount64(logic [63:0] value);
    int count = 0;
    for (int i = 0; i < 64; i++) count += int'(value[i]);
    return count;
  endfunction

  function automatic logic [63:0] mask_bytes(int bytes);
    logic [63:0] mask = '0;
    for (int b = 0; b < bytes; b++) mask[8*b+:8] = 8'hFF;
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // Probe frames
  // --------------------------------------------------------------------------
  class probe_frame;
    int unsigned port;
    int unsigned stream;
    int unsigned seq;
    int unsigned length;
    int unsigned gap;  // idle cycles before the frame
    bit cut;  // port reset after cut_words words
    bit cut_end;  // truncated END entry after cut_words words, as an admission cut
    int unsigned cut_words;
    byte unsigned data[];
    logic [63:0] payload[$];  // payload words as sent, before errors
    int unsigned flips;  // bit errors injected into the payload
    bit code_error;  // ends with a code error
  endclass

  logic [63:0] tx_word[STREAMS];  // last generated PRBS word of each stream
  int unsigned tx_seq[STREAMS];

  function automatic int payload_bytes(int length);
    return (length > 36) ? length - 36 : 0;
  endfunction

  function automatic probe_frame make_frame(int port, int stream, int length);
    probe_frame frame = new();
    int         words;
    frame.port   = port;
    frame.stream = stream;
    frame.seq    = tx_seq[stream];
    frame.length = length;
    frame.gap    = 0;
    frame.cut    = 0;
    frame.cut_end = 0;
    frame.flips  = 0;
    frame.code_error = 0;
    tx_seq[stream]++;
    frame.data = new[length];
    for (int i = 0; i < length; i++) frame.data[i] = 8'($urandom);
    frame.data[12] = 8'h88;
    frame.data[13] = 8'hB5;
    frame.data[14] = 8'(stream);
    frame.data[15] = 8'h01;
    for (int i = 0; i < 4; i++) frame.data[16+i] = 8'(frame.seq >> (24 - 8 * i));
    for (int i = 28; i < 32; i++) frame.data[i] = 8'h00;
    words = (payload_bytes(length) + 7) / 8;
    for (int w = 0; w < words; w++) begin
      tx_word[stream] = continue_word(cfg_order[stream], tx_word[stream]);
      frame.payload.push_back(tx_word[stream]);
      for (int b = 0; b < 8; b++) begin
        if (32 + 8 * w + b < length - 4) frame.data[32+8*w+b] = tx_word[stream][8*b+:8];
      end
    end
    return frame;
  endfunction

  function automatic void flip_bit(probe_frame frame, int payload_bit);
    frame.data[32+payload_bit/8] ^= 8'(1 << (payload_bit % 8));
    frame.flips++;
  endfunction

  // Frames queued per port, driven one word per cycle
  probe_frame port_queue[NP] [$];
  int         port_busy [NP];

  initial begin
    for (int p = 0; p < NP; p++) begin
      pword_valid[p] = 1'b0;
      pword[p]       = '0;
      port_busy[p]   = 0;
    end
  end

  task automatic drive_port(int p);
    probe_frame      frame;
    gsb_probe_word_t word;
    int              words;
    forever begin
      @(negedge clk);
      pword_valid[p] = 1'b0;
      if (port_queue[p].size() == 0) continue;
      frame = port_queue[p].pop_front();
      port_busy[p] = 1;
      repeat (frame.gap) @(negedge clk);
      words = (frame.length + 7) / 8;
      for (int w = 0; w < words; w++) begin
        if (frame.cut && w == frame.cut_words) begin
          pword_valid[p]   = 1'b0;
          port_in_reset[p] = 1'b1;
          repeat (4) @(negedge clk);
          port_in_reset[p] = 1'b0;
          repeat (4) @(negedge clk);
          break;
        end
        if (frame.cut_end && w == frame.cut_words) begin
          word                       = '0;
          word.eof                   = 1'b1;
          word.port                  = PORT_W'(p);
          word.tag                   = 8'(frame.seq);
          word.gen                   = generation;
          word.fend.length           = LEN_W'(8 * w);
          word.fend.errors.truncated = 1'b1;
          pword[p]                   = word;
          pword_valid[p]             = 1'b1;
          break;
        end
        word                        = '0;
        word.sof                    = (w == 0);
        word.eof                    = (w == words - 1);
        word.port                   = PORT_W'(p);
        word.tag                    = 8'(frame.seq);
        word.gen                    = generation;
        word.bytes                  = BYTE_CNT_W'((w == words - 1) ? frame.length - 8 * w : 8);
        word.ts.u                   = 80'(cycle) << 16;
        word.fend.length            = LEN_W'(frame.length);
        word.fend.good              = !frame.code_error;
        word.fend.errors.code_error = frame.code_error && (w == words - 1);
        for (int b = 0; b < 8; b++) begin
          if (8 * w + b < frame.length) word.data[8*b+:8] = frame.data[8*w+b];
        end
        pword[p]       = word;
        pword_valid[p] = 1'b1;
        // Random one-cycle holes, as the frame assembler leaves them
        if (w != words - 1 && $urandom_range(0, 5) == 0) begin
          @(negedge clk);
          pword_valid[p] = 1'b0;
        end
        if (w != words - 1) @(negedge clk);
      end
      port_busy[p] = 0;
    end
  endtask

  for (genvar p = 0; p < NP; p++) begin : g_drive
    initial begin
      wait (rst_n);
      drive_port(p);
    end
  end

  task automatic wait_ports_idle();
    bit busy;
    do begin
      @(negedge clk);
      busy = 0;
      for (int p = 0; p < NP; p++) busy |= (port_queue[p].size() != 0) || port_busy[p] != 0;
    end while (busy);
    repeat (40) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Lane model
  // --------------------------------------------------------------------------
  typedef struct {
    bit              ctx_valid;
    int unsigned     ctx_stream;
    int unsigned     ctx_order;
    int unsigned     ctx_next;
    bit              break_pending;
    bit              chain_valid;
    logic [63:0]     chain;
    bit              last_match;
    int unsigned     match_run;
    logic [63:0]     reference;
    bit              locked;
    int unsigned     lock_run;
    int unsigned     window_count;
    int unsigned     window_errors;
    longint unsigned count[L_NUM];
  } lane_model_t;

  lane_model_t lane[NP];
  int unsigned model_run;
  int unsigned model_window;
  int unsigned model_threshold;

  function automatic void model_reset_lanes();
    lane_model_t empty;
    empty.ctx_valid     = 0;
    empty.ctx_stream    = 0;
    empty.ctx_order     = 0;
    empty.ctx_next      = 0;
    empty.break_pending = 0;
    empty.chain_valid   = 0;
    empty.chain         = '0;
    empty.last_match    = 0;
    empty.match_run     = 0;
    empty.reference     = '0;
    empty.locked        = 0;
    empty.lock_run      = 0;
    empty.window_count  = 0;
    empty.window_errors = 0;
    for (int k = 0; k < L_NUM; k++) empty.count[k] = 0;
    for (int p = 0; p < NP; p++) lane[p] = empty;
  endfunction

  function automatic void model_word(int p, int order, logic [63:0] word, int bytes);
    logic [63:0] mask = mask_bytes(bytes);
    logic [63:0] expect_bits;
    logic [63:0] chain_next;
    bit          chain_next_valid;
    bit          match;
    int          run_target = (model_run == 0) ? 1 : model_run;
    int          window_target = (model_window == 0) ? 1 : model_window;
    int          bit_errors;
    bit          new_chain = lane[p].break_pending;
    lane[p].break_pending = 0;

    // Chain and match
    if (new_chain) begin
      match            = 0;
      chain_next       = word;
      chain_next_valid = (bytes == 8);
    end else begin
      expect_bits      = continue_word(order, lane[p].chain);
      match            = lane[p].chain_valid && ((word & mask) == (expect_bits & mask)) &&
          (bytes == 8 || lane[p].last_match);
      chain_next       = (bytes == 8) ? word : expect_bits;
      chain_next_valid = (bytes == 8) ? 1 : lane[p].chain_valid;
    end
    lane[p].chain       = chain_next;
    lane[p].chain_valid = chain_next_valid;
    lane[p].last_match  = match;
    lane[p].match_run   = match ? lane[p].match_run + 1 : 0;

    // Reference
    expect_bits         = continue_word(order, lane[p].reference);
    bit_errors          = popcount64((word ^ expect_bits) & mask);
    lane[p].reference   = (match && lane[p].match_run >= run_target) ? chain_next : expect_bits;

    // Lock
    if (new_chain) begin
      if (lane[p].locked) lane[p].count[L_LOSSES]++;
      lane[p].locked   = 0;
      lane[p].lock_run = 0;
      lane[p].count[L_UNLOCKED] += 8 * bytes;
    end else if (lane[p].locked) begin
      lane[p].count[L_CHECKED] += 8 * bytes;
      lane[p].count[L_ERRORS] += bit_errors;
      if (lane[p].window_errors + bit_errors > model_threshold) begin
        lane[p].locked   = 0;
        lane[p].lock_run = 0;
        lane[p].count[L_LOSSES]++;
      end else if (lane[p].window_count + 1 >= window_target) begin
        lane[p].window_count  = 0;
        lane[p].window_errors = 0;
      end else begin
        lane[p].window_count++;
        lane[p].window_errors += bit_errors;
      end
    end else begin
      lane[p].count[L_UNLOCKED] += 8 * bytes;
      lane[p].lock_run = match ? lane[p].lock_run + 1 : 0;
      if (lane[p].lock_run >= run_target) begin
        lane[p].locked        = 1;
        lane[p].window_count  = 0;
        lane[p].window_errors = 0;
        lane[p].count[L_GAINS]++;
      end
    end
  endfunction

  // Whole frame as the lane sees it; a frame cut by a port reset is only
  // partly modelled. A frame cut at admission delivers its payload words up
  // to the cut but the last, which waits for the FCS and is dropped with the
  // truncated end.
  function automatic void model_frame(probe_frame frame);
    int          p = frame.port;
    int          bytes;
    int          payload_words;
    logic [63:0] word;
    bit          new_chain;
    if (!(cfg_enable[frame.stream] && cfg_port[frame.stream] == p)) begin
      lane[p].count[L_MISROUTED]++;
      return;
    end
    lane[p].count[L_FRAMES]++;
    new_chain = !lane[p].ctx_valid || lane[p].ctx_stream != frame.stream ||
        lane[p].ctx_order != cfg_order[frame.stream] || lane[p].ctx_next != frame.seq;
    if (new_chain) begin
      lane[p].count[L_RESEEDS]++;
      lane[p].break_pending = 1;
    end
    lane[p].ctx_valid  = 1;
    lane[p].ctx_stream = frame.stream;
    lane[p].ctx_order  = cfg_order[frame.stream];
    lane[p].ctx_next   = frame.seq + 1;
    payload_words = (payload_bytes(frame.length) + 7) / 8;
    if (frame.cut_end) payload_words = (frame.cut_words > 5) ? frame.cut_words - 5 : 0;
    for (int w = 0; w < payload_words; w++) begin
      bytes = payload_bytes(frame.length) - 8 * w;
      if (bytes > 8) bytes = 8;
      word = '0;
      for (int b = 0; b < bytes; b++) word[8*b+:8] = frame.data[32+8*w+b];
      model_word(p, cfg_order[frame.stream], word, bytes);
    end
    if (frame.code_error || frame.cut_end) lane[p].ctx_valid = 0;
  endfunction

  function automatic void model_port_reset(int p);
    lane[p].ctx_valid     = 0;
    lane[p].break_pending = 1;
  endfunction

  task automatic send(probe_frame frame);
    port_queue[frame.port].push_back(frame);
    model_frame(frame);
  endtask

  task automatic check_lanes(string label);
    longint unsigned value;
    $display(
        "%s: lane 0 model checked %0d errors %0d unlocked %0d gains %0d losses %0d frames %0d reseeds %0d",
        label, lane[0].count[L_CHECKED], lane[0].count[L_ERRORS], lane[0].count[L_UNLOCKED],
        lane[0].count[L_GAINS], lane[0].count[L_LOSSES], lane[0].count[L_FRAMES],
        lane[0].count[L_RESEEDS]);
    for (int p = 0; p < NP; p++) begin
      for (int k = 0; k < L_NUM; k++) begin
        read_counter(R_LANE_CNT + 16'(p * 64 + k * 8), value);
        check(value == lane[p].count[k], $sformatf(
              "%s: lane %0d counter %0d is %0d, model %0d", label, p, k, value, lane[p].count[k]));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence model, descriptors and verdicts
  // --------------------------------------------------------------------------
  typedef struct {
    bit              started;
    int unsigned     expected;
    logic [63:0]     window;
    longint unsigned count[S_NUM];
  } stream_model_t;

  stream_model_t stream_model[STREAMS];

  typedef struct {
    bit          flush;
    int unsigned gen;
    int unsigned index;           // descriptor order
    int unsigned flushes_before;  // flush tokens queued ahead of this descriptor
    int unsigned port;
    int unsigned tag;
    int unsigned stream;
    int unsigned seq;
    bit          good;
    logic [31:0] rx_t16;
    logic [31:0] tx_t16;
    int unsigned rx_epoch;
    int unsigned tx_epoch;
    bit          rx_locked;
    bit          tx_locked;
    int          release_cycle;   // first cycle its verdict may be offered
  } seq_item_t;

  seq_item_t   desc_list         [ $];
  seq_item_t   vrd_list          [ $];
  seq_item_t   port_vrd_list     [NP] [$];
  seq_item_t   open_items        [NP] [$];
  int          desc_queued;
  int          desc_sent;
  int          flushes_queued;
  int          flushes_sent;
  gsb_sample_t expected_samples  [ $];
  int          samples_seen;
  bit          manual_drive = 0;

  // Verdicts by port, as the classifier's verdict lane offers them: each once
  // its own descriptor has been taken and its hold has passed
  bit          port_verdicts = 0;
  int          verdict_hold = 0;

  function automatic int verdicts_queued();
    int total = vrd_list.size();
    for (int p = 0; p < NP; p++) total += port_vrd_list[p].size();
    return total;
  endfunction

  function automatic void model_sequence(seq_item_t item, bit flushed);
    int unsigned s = item.stream;
    int unsigned ahead;
    int unsigned behind;
    gsb_sample_t sample;
    if (!tracked_in(item.gen, s, item.port)) return;
    if (flushed) begin
      stream_model[s].count[S_FLUSHED]++;
      return;
    end
    if (!item.good) begin
      stream_model[s].count[S_BAD]++;
      return;
    end
    stream_model[s].count[S_RECEIVED]++;
    ahead  = item.seq - stream_model[s].expected;
    behind = stream_model[s].expected - item.seq;
    if (!stream_model[s].started) begin
      stream_model[s].started  = 1;
      stream_model[s].expected = item.seq + 1;
      stream_model[s].window   = 64'd1;
    end else if (ahead < 32'h8000_0000) begin
      stream_model[s].count[S_LOST] += ahead;
      stream_model[s].window = (ahead >= 63) ? 64'd1 : ((stream_model[s].window << (ahead + 1)) | 64'd1);
      stream_model[s].expected = item.seq + 1;
    end else if (behind >= 1 && behind <= 64) begin
      if (stream_model[s].window[behind-1]) begin
        stream_model[s].count[S_DUPLICATE]++;
      end else begin
        stream_model[s].count[S_REORDERED]++;
        stream_model[s].window[behind-1] = 1'b1;
      end
    end else begin
      stream_model[s].count[S_LATE]++;
    end
    sample               = '0;
    sample.source        = SOURCE_W'(16 + s);
    sample.latency       = item.rx_t16 - item.tx_t16;
    sample.gen           = GEN_W'(item.gen);
    sample.start_gen     = GEN_W'(item.gen);
    sample.step          = item.rx_epoch != item.tx_epoch;
    sample.start_locked  = item.tx_locked;
    sample.end_locked    = item.rx_locked;
    sample.end_port      = PORT_W'(item.port);
    sample.end_tag       = TAG_W'(item.tag);
    sample.seq           = item.seq;
    sample.end_ts.u      = 80'(item.rx_t16) << 12;
    sample.end_ts.epoch  = EPOCH_W'(item.rx_epoch);
    sample.end_ts.locked = item.rx_locked;
    expected_samples.push_back(sample);
  endfunction

  int tag_next[NP];

  function automatic seq_item_t make_item(int port, int stream, int seq, bit good);
    seq_item_t item;
    item.flush          = 0;
    item.gen            = int'(generation);
    item.index          = desc_queued;
    item.flushes_before = flushes_queued;
    desc_queued++;
    item.port          = port;
    item.tag           = tag_next[port];
    tag_next[port]     = (tag_next[port] + 1) % 256;
    item.stream        = stream;
    item.seq           = seq;
    item.good          = good;
    item.tx_t16        = $urandom;
    item.rx_t16        = item.tx_t16 + $urandom_range(0, 100000) - 1000;
    item.tx_epoch      = $urandom_range(0, 3);
    item.rx_epoch      = ($urandom_range(0, 3) == 0) ? (item.tx_epoch + 1) % 4 : item.tx_epoch;
    item.rx_locked     = $urandom_range(0, 1);
    item.tx_locked     = $urandom_range(0, 1);
    item.release_cycle = 0;
    return item;
  endfunction

  function automatic gsb_desc_t desc_of(seq_item_t item);
    gsb_desc_t desc;
    desc                    = '0;
    desc.port               = PORT_W'(item.port);
    desc.tag                = TAG_W'(item.tag);
    desc.role               = ROLE_PROBE;
    desc.gen                = GEN_W'(item.gen);
    desc.ts.u               = 80'(item.rx_t16) << 12;
    desc.ts.epoch           = EPOCH_W'(item.rx_epoch);
    desc.ts.locked          = item.rx_locked;
    desc.probe.stream       = STREAM_W'(item.stream);
    desc.probe.seq          = item.seq;
    desc.probe.tx_ts.u      = (80'(item.tx_t16) << 12) | 80'($urandom_range(0, 4095));
    desc.probe.tx_ts.epoch  = EPOCH_W'(item.tx_epoch);
    desc.probe.tx_ts.locked = item.tx_locked;
    return desc;
  endfunction

  function automatic gsb_verdict_t verdict_of(seq_item_t item);
    gsb_verdict_t verdict;
    verdict                = '0;
    verdict.kind           = item.flush ? VERDICT_FLUSH : VERDICT_END;
    verdict.port           = PORT_W'(item.port);
    verdict.tag            = TAG_W'(item.tag);
    verdict.good           = item.good;
    verdict.errors.bad_fcs = !item.good;
    return verdict;
  endfunction

  // Descriptors in list order; each verdict waits for its descriptor
  task automatic drive_descriptors();
    seq_item_t item;
    forever begin
      @(negedge clk);
      if (manual_drive) continue;
      pdesc_valid = 1'b0;
      if (desc_list.size() == 0) continue;
      if (flushes_sent < desc_list[0].flushes_before) continue;
      if ($urandom_range(0, 3) == 0) continue;
      item        = desc_list.pop_front();
      pdesc       = desc_of(item);
      pdesc_valid = 1'b1;
      #0.5;
      while (!pdesc_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(posedge clk);
      desc_sent++;
    end
  endtask

  task automatic drive_verdicts();
    seq_item_t item;
    int ready_ports[$];
    forever begin
      @(negedge clk);
      if (manual_drive) continue;
      pvrd_valid = 1'b0;
      if (port_verdicts) begin
        ready_ports.delete();
        for (int p = 0; p < NP; p++) begin
          if (port_vrd_list[p].size() != 0 && desc_sent >= port_vrd_list[p][0].index + 1 &&
              cycle >= port_vrd_list[p][0].release_cycle) begin
            ready_ports.push_back(p);
          end
        end
        if (ready_ports.size() == 0) continue;
        if ($urandom_range(0, 2) == 0) continue;
        item = port_vrd_list[ready_ports[$urandom_range(0, ready_ports.size()-1)]].pop_front();
      end else begin
        if (vrd_list.size() == 0) continue;
        if (desc_sent < vrd_list[0].index + 1) continue;
        if ($urandom_range(0, 2) == 0) continue;
        item = vrd_list.pop_front();
      end
      pvrd       = verdict_of(item);
      pvrd_valid = 1'b1;
      #0.5;
      while (!pvrd_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(posedge clk);
      if (item.flush) flushes_sent++;
      // Checker order is arrival order across ports
      if (port_verdicts && !item.flush) model_sequence(item, 0);
    end
  endtask

  // --------------------------------------------------------------------------
  // Settings slot model
  // --------------------------------------------------------------------------
  // A descriptor holds the slot of its generation from its acceptance until
  // its verdict, and a good tracked frame holds it on until its sample leaves.
  localparam int QUIET_CYCLES = 32;

  typedef struct {
    int unsigned gen;
    int unsigned stream;
  } held_item_t;

  held_item_t accepted_items[NP][$];
  held_item_t sample_items[$];

  int slot_held[NUM_SLOTS];
  int live_slot[NUM_SLOTS];  // queued in the testbench or held
  bit first_word_held[NP];
  int first_word_gen[NP];
  int quiet_cycles;
  int max_gens_held;

  function automatic void release_item(held_item_t item);
    slot_held[item.gen%NUM_SLOTS]--;
    live_slot[item.gen%NUM_SLOTS]--;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) accepted_items[p].delete();
      sample_items.delete();
      for (int n = 0; n < NUM_SLOTS; n++) begin
        slot_held[n] = 0;
        live_slot[n] = 0;
      end
      for (int p = 0; p < NP; p++) first_word_held[p] = 0;
      quiet_cycles = 0;
    end else begin
      int         gens_held;
      bit         quiet;
      held_item_t item;

      // Held slots must read busy
      gens_held = 0;
      quiet = !pdesc_valid && !pvrd_valid;
      for (int p = 0; p < NP; p++) quiet &= !pword_valid[p];
      for (int n = 0; n < NUM_SLOTS; n++) begin
        if (slot_held[n] > 0) begin
          gens_held++;
          quiet = 0;
          check(busy_slot[n], $sformatf("slot %0d holds items but reads idle", n));
        end
      end
      if (gens_held > max_gens_held) max_gens_held = gens_held;

      // A lane holds a first word at its input and in the next cycle
      for (int p = 0; p < NP; p++) begin
        if (first_word_held[p]) begin
          check(busy_slot[first_word_gen[p]%NUM_SLOTS], $sformatf(
                "lane %0d first word of generation %0d not busy", p, first_word_gen[p]));
        end
        if (pword_valid[p] && pword[p].sof) begin
          check(busy_slot[pword[p].gen%NUM_SLOTS], $sformatf(
                "lane %0d first word offered, slot not busy", p));
        end
        first_word_held[p] = pword_valid[p] && pword[p].sof && !port_in_reset[p];
        first_word_gen[p]  = int'(pword[p].gen);
      end

      // Nothing held and no input for a while
      quiet_cycles = quiet ? quiet_cycles + 1 : 0;
      if (quiet_cycles >= QUIET_CYCLES) begin
        check(busy_slot == '0, $sformatf("busy_slot %b with nothing in flight", busy_slot));
      end

      // Sample leaves
      if (psmp_valid && psmp_ready) begin
        if (sample_items.size() != 0) release_item(sample_items.pop_front());
      end

      // Verdict or flush token
      if (pvrd_valid && pvrd_ready) begin
        if (pvrd.kind == VERDICT_FLUSH) begin
          while (accepted_items[pvrd.port].size() != 0) begin
            release_item(accepted_items[pvrd.port].pop_front());
          end
        end else if (accepted_items[pvrd.port].size() != 0) begin
          item = accepted_items[pvrd.port].pop_front();
          if (pvrd.good && tracked_in(item.gen, item.stream, pvrd.port)) begin
            sample_items.push_back(item);
          end else begin
            release_item(item);
          end
        end
      end

      // Descriptor arrives, after a flush of the same cycle
      if (pdesc_valid && pdesc_ready) begin
        item.gen    = int'(pdesc.gen);
        item.stream = int'(pdesc.probe.stream);
        accepted_items[pdesc.port].push_back(item);
        slot_held[item.gen%NUM_SLOTS]++;
      end
    end
  end

  // Frames each port holds in the checker, counted at its inputs, and the
  // open frames of a port at the source when its descriptor is refused
  int held_frames[NP];
  int refusals;
  int max_source_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) held_frames[p] = 0;
    end else begin
      if (pvrd_valid && pvrd_ready) begin
        if (pvrd.kind == VERDICT_FLUSH) held_frames[pvrd.port] = 0;
        else held_frames[pvrd.port]--;
      end
      if (pdesc_valid && pdesc_ready) begin
        held_frames[pdesc.port]++;
        check(held_frames[pdesc.port] <= PEND_DEPTH, $sformatf(
              "port %0d holds %0d frames", pdesc.port, held_frames[pdesc.port]));
      end else if (pdesc_valid) begin
        automatic int open_frames = held_frames[pdesc.port] + 1;
        refusals++;
        foreach (desc_list[i]) if (desc_list[i].port == pdesc.port) open_frames++;
        if (open_frames > max_source_open) max_source_open = open_frames;
      end
    end
  end

  // Sample monitor with optional stalls. With collect_samples set, samples
  // are kept for a model that is run after them.
  int          stall_mode;
  bit          collect_samples = 0;
  gsb_sample_t collected_samples[$];

  function automatic bit sample_matches(gsb_sample_t sample, gsb_sample_t expect_sample);
    return sample.end_ts.u[TIME_W-1:12] == expect_sample.end_ts.u[TIME_W-1:12] &&
        sample.source == expect_sample.source && sample.latency == expect_sample.latency &&
        sample.gen == expect_sample.gen && sample.start_gen == expect_sample.start_gen &&
        sample.step == expect_sample.step && sample.start_locked == expect_sample.start_locked &&
        sample.end_locked == expect_sample.end_locked && sample.end_port == expect_sample.end_port &&
        sample.end_tag == expect_sample.end_tag && sample.seq == expect_sample.seq &&
        sample.start_port == '0 && sample.start_tag == '0;
  endfunction

  task automatic compare_sample(gsb_sample_t sample);
    gsb_sample_t expect_sample;
    if (expected_samples.size() == 0) begin
      check(0, "sample without a good tracked frame");
      return;
    end
    expect_sample = expected_samples.pop_front();
    check(sample_matches(sample, expect_sample), $sformatf(
          "sample seq %0d source %0d latency %0d, expected seq %0d source %0d latency %0d",
          sample.seq, sample.source, sample.latency, expect_sample.seq, expect_sample.source,
          expect_sample.latency));
  endtask

  initial begin
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (stall_mode == 2) psmp_ready = ($urandom_range(0, 99) < 3);
      else if (stall_mode == 1) psmp_ready = ($urandom_range(0, 3) != 0);
      else psmp_ready = 1'b1;
      #0.5;
      if (psmp_valid && psmp_ready) begin
        samples_seen++;
        if (collect_samples) collected_samples.push_back(psmp);
        else compare_sample(psmp);
      end
    end
  end

  // Queue a frame: descriptor, then verdict or flush later
  task automatic queue_frame(int port, int stream, int unsigned seq, bit good);
    seq_item_t item = make_item(port, stream, seq, good);
    live_slot[item.gen%NUM_SLOTS]++;
    desc_list.push_back(item);
    open_items[port].push_back(item);
  endtask

  task automatic release_verdicts(int port);
    while (open_items[port].size() != 0) begin
      seq_item_t item = open_items[port].pop_front();
      if (port_verdicts) begin
        item.release_cycle = cycle + verdict_hold;
        port_vrd_list[port].push_back(item);
      end else begin
        vrd_list.push_back(item);
        model_sequence(item, 0);
      end
    end
  endtask

  // The token waits for every descriptor queued before it, and later
  // descriptors wait for the token
  task automatic queue_flush(int port);
    seq_item_t item;
    while (open_items[port].size() != 0) model_sequence(open_items[port].pop_front(), 1);
    item       = make_item(port, 0, 0, 0);
    item.flush = 1;
    desc_queued--;
    item.index = desc_queued - 1;
    if (port_verdicts) port_vrd_list[port].push_back(item);
    else vrd_list.push_back(item);
    flushes_queued++;
  endtask

  task automatic wait_sequence_idle();
    int timeout = 20000;
    while (desc_list.size() != 0 || verdicts_queued() != 0) @(negedge clk);
    while (expected_samples.size() != 0 && timeout > 0) begin
      @(negedge clk);
      timeout--;
    end
    repeat (30) @(negedge clk);
  endtask

  task automatic check_streams(string label);
    longint unsigned        value;
    logic            [31:0] word;
    $display(
        "%s: stream 0 model received %0d lost %0d duplicate %0d reordered %0d late %0d bad %0d flushed %0d",
        label, stream_model[0].count[0], stream_model[0].count[1], stream_model[0].count[2],
        stream_model[0].count[3], stream_model[0].count[4], stream_model[0].count[5],
        stream_model[0].count[6]);
    for (int s = CONFIGURED; s < STREAMS; s++) begin
      for (int k = 0; k < S_NUM; k++) begin
        check(stream_model[s].count[k] == 0, $sformatf(
              "%s: absent stream %0d counted in the model", label, s));
      end
    end
    for (int s = 0; s < CONFIGURED; s++) begin
      for (int k = 0; k < S_NUM; k++) begin
        read_counter(R_STREAM_CNT + 16'(s * 64 + k * 8), value);
        check(value == stream_model[s].count[k], $sformatf(
              "%s: stream %0d counter %0d is %0d, model %0d",
              label,
              s,
              k,
              value,
              stream_model[s].count[k]
              ));
      end
      if (stream_model[s].started) begin
        reg_read(R_STREAM_CNT + 16'(s * 64 + 56), word);
        check(word == stream_model[s].expected, $sformatf(
              "%s: stream %0d expected %0d, model %0d", label, s, word, stream_model[s].expected));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic start_streams(int orders[NP], int ports[STREAMS]);
    for (int s = 0; s < STREAMS; s++) begin
      set_stream(s, ports[s] >= 0, (ports[s] >= 0) ? ports[s] : 0, orders[s]);
      tx_word[s] = {$urandom, $urandom} | 64'h1;
      tx_seq[s]  = $urandom;
    end
    do_commit();
  endtask

  // Stream numbers at or past the configured count, each on the port bound to
  // the stream that shares its low bits
  task automatic run_alias(int rounds);
    int orders[NP] = '{0, 1, 2, 3, 0, 1, 2, 3};
    int ports[STREAMS];
    int unsigned base[STREAMS];
    int port;
    for (int s = 0; s < STREAMS; s++) ports[s] = s % CONFIGURED;
    start_streams(orders, ports);
    for (int s = 0; s < STREAMS; s++) base[s] = $urandom;
    for (int r = 0; r < rounds; r++) begin
      for (int s = 0; s < STREAMS; s++) begin
        port = s % CONFIGURED;
        send(make_frame(port, s, 64 + 8 * ((r + s) % 8)));
        queue_frame(port, s, base[s], $urandom_range(0, 7) != 0);
        base[s]++;
      end
      for (int p = 0; p < CONFIGURED; p++) release_verdicts(p);
      if (r % 4 == 3) begin
        wait_ports_idle();
        wait_sequence_idle();
      end
    end
    wait_ports_idle();
    wait_sequence_idle();
    check(expected_samples.size() == 0, $sformatf("%0d samples missing", expected_samples.size()));
    check(CONFIGURED == STREAMS || lane[0].count[L_MISROUTED] != 0,
          "no frame of an absent stream reached its alias port");
    check_lanes("alias");
    check_streams("alias");
  endtask

  // Every order, lengths covering every value mod 8, sparse errors, a misrouted stream
  task automatic run_orders(int rounds);
    int orders[NP] = '{0, 1, 2, 3, 0, 1, 2, 3};
    int ports[STREAMS] = '{0, 1, 2, 3, 4, 5, 6, 7};
    probe_frame frame;
    int length;
    start_streams(orders, ports);
    for (int r = 0; r < rounds; r++) begin
      for (int s = 0; s < STREAMS; s++) begin
        length = (r % 3 == 2) ? $urandom_range(64, 1600) : 64 + ((r + s) % 16);
        // Stream 7 is seen on port 6 now and then
        frame  = make_frame((s == 7 && r % 5 == 4) ? 6 : s, s, length);
        if (r > 12 && $urandom_range(0, 3) == 0 && payload_bytes(length) > 0) begin
          flip_bit(frame, $urandom_range(0, payload_bytes(length) * 8 - 1));
        end
        frame.gap = $urandom_range(0, 3);
        send(frame);
      end
      if (r % 4 == 0) wait_ports_idle();
    end
    wait_ports_idle();
    check_lanes("orders");
    reg_write(R_CONTROL, 32'h1);
    for (int p = 0; p < NP; p++) for (int k = 0; k < L_NUM; k++) lane[p].count[k] = 0;
    check_lanes("clear");
  endtask

  // Errors in the first payload word of 64-byte and long probes after lock
  task automatic run_first_word();
    int orders[NP] = '{3, 2, 1, 0, 3, 2, 1, 0};
    int ports[STREAMS] = '{0, 1, 2, 3, -1, -1, -1, -1};
    probe_frame frame;
    longint unsigned injected[NP];
    longint unsigned value;
    start_streams(orders, ports);
    for (int p = 0; p < 4; p++) injected[p] = 0;
    // Lock first: 64-byte probes carry three full words and a partial one
    for (int r = 0; r < 6; r++) begin
      for (int s = 0; s < 4; s++) send(make_frame(s, s, 64));
    end
    wait_ports_idle();
    for (int p = 0; p < 4; p++)
      check(lane[p].locked, $sformatf("lane %0d not locked in the model", p));
    for (int r = 0; r < 24; r++) begin
      for (int s = 0; s < 4; s++) begin
        frame = make_frame(s, s, (r % 2 == 0) ? 64 : 1518);
        // Stay below the threshold of 8 per window of 64 words
        if (r % 4 == s % 4) begin
          int first_bit = $urandom_range(0, 63);
          flip_bit(frame, first_bit);
          flip_bit(frame, (first_bit + $urandom_range(1, 63)) % 64);
        end
        injected[s] += frame.flips;
        send(frame);
      end
    end
    wait_ports_idle();
    for (int p = 0; p < 4; p++) begin
      read_counter(R_LANE_CNT + 16'(p * 64 + L_ERRORS * 8), value);
      check(value == injected[p], $sformatf(
            "lane %0d error bits %0d, injected %0d", p, value, injected[p]));
      read_counter(R_LANE_CNT + 16'(p * 64 + L_LOSSES * 8), value);
      check(value == 0, $sformatf("lane %0d lost lock", p));
    end
    check_lanes("first word");
  endtask

  // Burst that breaks lock, relock, sequence gap and port resets
  task automatic run_burst();
    int orders[NP] = '{1, 3, 0, 2, 1, 3, 0, 2};
    int ports[STREAMS] = '{0, 1, 2, 3, -1, -1, -1, -1};
    probe_frame frame;
    longint unsigned value;
    logic [31:0] status;
    start_streams(orders, ports);
    for (int r = 0; r < 8; r++) for (int s = 0; s < 4; s++) send(make_frame(s, s, 200));
    wait_ports_idle();
    reg_read(R_STATUS, status);
    for (int p = 0; p < 4; p++)
      check(status[p] == lane[p].locked, $sformatf("lane %0d lock status", p));
    check(int'(status[23:16]) == CONFIGURED, $sformatf("STATUS reports %0d streams", status[23:16]));
    check(status[31:24] == '0, "STATUS bits 31:24 read as zero");

    // Burst of errors across two words
    for (int s = 0; s < 4; s++) begin
      frame = make_frame(s, s, 300);
      for (int b = 0; b < 40; b++) flip_bit(frame, 100 + 3 * b);
      send(frame);
    end
    for (int r = 0; r < 6; r++) for (int s = 0; s < 4; s++) send(make_frame(s, s, 160 + r));
    wait_ports_idle();
    check_lanes("burst");

    // Sequence gap on lane 1, code error on lane 2, port reset on lane 3
    tx_seq[1] += 3;
    frame = make_frame(2, 2, 128);
    frame.code_error = 1;
    send(frame);
    for (int r = 0; r < 4; r++) for (int s = 0; s < 3; s++) send(make_frame(s, s, 128));
    wait_ports_idle();
    port_in_reset[3] = 1'b1;
    repeat (5) @(negedge clk);
    port_in_reset[3] = 1'b0;
    model_port_reset(3);
    for (int r = 0; r < 4; r++) send(make_frame(3, 3, 128));
    wait_ports_idle();
    check_lanes("gap and reset");

    // Threshold change: any error in a window of 4 words breaks lock
    reg_write(R_LOCK_THRESHOLD, 32'd0);
    reg_write(R_LOCK_WINDOW, 32'd4);
    reg_write(R_LOCK_RUN, 32'd3);
    model_threshold = 0;
    model_window    = 4;
    model_run       = 3;
    for (int r = 0; r < 10; r++) begin
      for (int s = 0; s < 4; s++) begin
        frame = make_frame(s, s, $urandom_range(64, 300));
        if (r % 3 == 1) flip_bit(frame, $urandom_range(0, 8 * payload_bytes(frame.length) - 1));
        send(frame);
      end
    end
    wait_ports_idle();
    check_lanes("threshold 0");

    // Mid-frame port reset: the lane recovers and relocks
    frame = make_frame(0, 0, 1000);
    frame.cut = 1;
    frame.cut_words = 40;
    port_queue[0].push_back(frame);
    wait_ports_idle();
    read_counter(R_LANE_CNT + 16'(L_GAINS * 8), value);
    for (int r = 0; r < 6; r++) port_queue[0].push_back(make_frame(0, 0, 200));
    wait_ports_idle();
    begin
      longint unsigned gains;
      longint unsigned resets;
      read_counter(R_LANE_CNT + 16'(L_GAINS * 8), gains);
      read_counter(R_LANE_CNT + 16'(L_RESEEDS * 8), resets);
      check(gains == value + 1, $sformatf(
            "after a cut frame lock gains %0d, expected %0d", gains, value + 1));
      check(resets == lane[0].count[L_RESEEDS] + 1, "cut frame forces one reseed");
      read_counter(R_LANE_CNT + 16'(L_ERRORS * 8), value);
      check(value == lane[0].count[L_ERRORS], "errors after a cut frame");
    end
    reg_read(R_STATUS, status);
    check(status[0] == 1'b1, "lane 0 relocked after the cut frame");
  endtask

  // Frames cut at admission end with a truncated END entry. A cut frame of a
  // stream bound to another port is only counted as MISROUTED and leaves the
  // chain and the lock of the lane alone. A cut frame of the lane's own
  // stream ends its chain, so the next frame reseeds.
  task automatic run_cut();
    int orders[NP] = '{1, 3, 0, 2, 1, 3, 0, 2};
    int ports[STREAMS] = '{0, 1, 2, 3, -1, -1, -1, -1};
    probe_frame frame;
    longint unsigned value;
    logic [31:0] status;
    start_streams(orders, ports);
    for (int r = 0; r < 4; r++) send(make_frame(0, 0, 200));
    wait_ports_idle();
    check(lane[0].locked, "lane 0 not locked in the model");

    // Misrouted cut frames between frames that continue the chain
    for (int r = 0; r < 4; r++) begin
      frame           = make_frame(0, 1, 600);
      frame.cut_end   = 1;
      frame.cut_words = 10 + 7 * r;
      send(frame);
      send(make_frame(0, 0, 64 + r));
    end
    wait_ports_idle();
    read_counter(R_LANE_CNT + 16'(L_MISROUTED * 8), value);
    check(value == 4, $sformatf("misrouted cut frames: MISROUTED %0d, expected 4", value));
    read_counter(R_LANE_CNT + 16'(L_RESEEDS * 8), value);
    check(value == 1, $sformatf("misrouted cut frames: RESEEDS %0d, expected 1", value));
    read_counter(R_LANE_CNT + 16'(L_LOSSES * 8), value);
    check(value == 0, $sformatf("misrouted cut frames: LOCK_LOSSES %0d, expected 0", value));
    reg_read(R_STATUS, status);
    check(status[0], "misrouted cut frames: lane 0 lost lock");
    check_lanes("misrouted cut");

    // A cut frame of the bound stream
    frame           = make_frame(0, 0, 600);
    frame.cut_end   = 1;
    frame.cut_words = 30;
    send(frame);
    for (int r = 0; r < 4; r++) send(make_frame(0, 0, 200));
    wait_ports_idle();
    read_counter(R_LANE_CNT + 16'(L_RESEEDS * 8), value);
    check(value == 2, $sformatf("checked cut frame: RESEEDS %0d, expected 2", value));
    read_counter(R_LANE_CNT + 16'(L_LOSSES * 8), value);
    check(value == 1, $sformatf("checked cut frame: LOCK_LOSSES %0d, expected 1", value));
    read_counter(R_LANE_CNT + 16'(L_GAINS * 8), value);
    check(value == 2, $sformatf("checked cut frame: LOCK_GAINS %0d, expected 2", value));
    check_lanes("checked cut");
  endtask

  // One bit error in the last bit of the last full payload word of a locked
  // lane, followed by a partial word of v valid bytes. PRBS31 with v of 1 to
  // 3, PRBS23 with 1 to 2 and PRBS15 with 1 cannot see the error in the
  // partial word, which must therefore not match. PRBS7 sees it, and a full
  // last word is the plain case. Every case must count exactly one error bit
  // and keep lock, with LOCK_RUN 1 and 0.
  task automatic run_partial_tail();
    int orders[NP] = '{3, 2, 1, 0, 3, 2, 1, 0};
    int ports[STREAMS] = '{0, 1, 2, 3, -1, -1, -1, -1};
    int tail[4][3] = '{'{1, 2, 3}, '{1, 2, -1}, '{1, -1, -1}, '{0, 1, -1}};
    int cases = 0;
    probe_frame frame;
    longint unsigned errors_before[4];
    longint unsigned losses_before[4];
    longint unsigned value;
    logic [31:0] status;
    start_streams(orders, ports);
    for (int run = 1; run >= 0; run--) begin
      reg_write(R_LOCK_RUN, 32'(run));
      model_run = run;
      for (int r = 0; r < 3; r++) for (int s = 0; s < 4; s++) send(make_frame(s, s, 200));
      wait_ports_idle();
      for (int s = 0; s < 4; s++) check(lane[s].locked, $sformatf("lane %0d not locked", s));

      for (int step = 0; step < 3; step++) begin
        for (int s = 0; s < 4; s++) begin
          read_counter(R_LANE_CNT + 16'(s * 64 + L_ERRORS * 8), errors_before[s]);
          read_counter(R_LANE_CNT + 16'(s * 64 + L_LOSSES * 8), losses_before[s]);
        end
        for (int s = 0; s < 4; s++) begin
          if (tail[s][step] < 0) continue;
          // Four full payload words, then the tail
          frame = make_frame(s, s, 68 + tail[s][step]);
          flip_bit(frame, 4 * 64 - 1);
          send(frame);
          cases++;
        end
        for (int r = 0; r < 3; r++) for (int s = 0; s < 4; s++) send(make_frame(s, s, 200));
        wait_ports_idle();
        reg_read(R_STATUS, status);
        for (int s = 0; s < 4; s++) begin
          if (tail[s][step] < 0) continue;
          read_counter(R_LANE_CNT + 16'(s * 64 + L_ERRORS * 8), value);
          check(value - errors_before[s] == 1, $sformatf(
                "LOCK_RUN %0d, PRBS%0d, tail of %0d bytes: ERROR_BITS moved by %0d, expected 1",
                run, prbs_order(orders[s]), tail[s][step], value - errors_before[s]));
          read_counter(R_LANE_CNT + 16'(s * 64 + L_LOSSES * 8), value);
          check(value == losses_before[s], $sformatf(
                "LOCK_RUN %0d, PRBS%0d, tail of %0d bytes: %0d lock losses, expected none", run,
                prbs_order(orders[s]), tail[s][step], value - losses_before[s]));
          check(status[s], $sformatf("LOCK_RUN %0d, lane %0d unlocked", run, s));
        end
      end
      check_lanes($sformatf("partial tail, LOCK_RUN %0d", run));
    end
    check(cases == 16, $sformatf("%0d cases run", cases));
  endtask

  // Sequence outcomes, bad frames, flushes, samples
  task automatic run_sequence(int rounds);
    int orders[NP] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int ports[STREAMS] = '{0, 1, 2, 3, 4, 5, 6, -1};
    int unsigned base[STREAMS];
    int unsigned seq;
    int port;
    start_streams(orders, ports);
    for (int s = 0; s < STREAMS; s++) base[s] = $urandom;
    for (int r = 0; r < rounds; r++) begin
      for (int s = 0; s < STREAMS; s++) begin
        // Mostly in order, with loss, reorder, duplicates and late frames
        unique case ($urandom_range(
            0, 9
        ))
          0: seq = base[s] + $urandom_range(2, 5);
          1: seq = base[s] - $urandom_range(1, 6);
          2: seq = base[s] - 1;
          3: seq = base[s] - $urandom_range(65, 300);
          default: seq = base[s];
        endcase
        if (seq - base[s] < 32'h8000_0000) base[s] = seq + 1;
        port = (s == 6 && r % 4 == 0) ? 5 : (s == 7) ? 7 : s;
        queue_frame(port, s, seq, $urandom_range(0, 7) != 0);
      end
      for (int p = 0; p < NP; p++) begin
        // A port flush now and then retracts what is still open
        if (r % 7 == 6 && p == 2) begin
          queue_flush(p);
        end else if (open_items[p].size() >= $urandom_range(1, 3)) begin
          release_verdicts(p);
        end
      end
      if (r % 16 == 15) begin
        for (int p = 0; p < NP; p++) release_verdicts(p);
        wait_sequence_idle();
      end
    end
    for (int p = 0; p < NP; p++) release_verdicts(p);
    wait_sequence_idle();
    check(expected_samples.size() == 0, $sformatf("%0d samples missing", expected_samples.size()));
    check_streams("sequence");

    // A descriptor of the flushed port in the token's own cycle is kept, with
    // up to two open frames before it that leave room for it in the port queue
    for (int n = 0; n < ((PEND_DEPTH > 2) ? 2 : PEND_DEPTH - 1); n++) begin
      queue_frame(2, 2, base[2], 1);
      base[2]++;
    end
    wait_sequence_idle();
    begin
      seq_item_t item;
      while (open_items[2].size() != 0) model_sequence(open_items[2].pop_front(), 1);
      item = make_item(2, 2, base[2], 1);
      live_slot[item.gen%NUM_SLOTS]++;
      base[2]++;
      manual_drive = 1;
      @(negedge clk);
      pdesc                    = '0;
      pdesc.port               = 3'd2;
      pdesc.tag                = TAG_W'(item.tag);
      pdesc.role               = ROLE_PROBE;
      pdesc.gen                = GEN_W'(item.gen);
      pdesc.ts.u               = 80'(item.rx_t16) << 12;
      pdesc.ts.epoch           = EPOCH_W'(item.rx_epoch);
      pdesc.ts.locked          = item.rx_locked;
      pdesc.probe.stream       = 3'd2;
      pdesc.probe.seq          = item.seq;
      pdesc.probe.tx_ts.u      = 80'(item.tx_t16) << 12;
      pdesc.probe.tx_ts.epoch  = EPOCH_W'(item.tx_epoch);
      pdesc.probe.tx_ts.locked = item.tx_locked;
      pvrd                     = '0;
      pvrd.kind                = VERDICT_FLUSH;
      pvrd.port                = 3'd2;
      pdesc_valid              = 1'b1;
      pvrd_valid               = 1'b1;
      #0.5;
      check(pdesc_ready && pvrd_ready, "descriptor and flush taken together");
      @(negedge clk);
      pdesc_valid = 1'b0;
      pvrd_valid  = 1'b0;
      repeat (8) @(negedge clk);
      desc_sent++;
      manual_drive = 0;
      vrd_list.push_back(item);
      model_sequence(item, 0);
      wait_sequence_idle();
      check_streams("flush with a descriptor");
    end

    // A restarted stream takes its next number as expected, with no loss
    reg_write(R_CONTROL, 32'h100);
    stream_model[0].started = 0;
    queue_frame(0, 0, base[0] + 1000, 1);
    release_verdicts(0);
    wait_sequence_idle();
    check_streams("restart");
  endtask

  // One port at a time gets more open frames than the checker holds, and its
  // verdicts come after a hold, by port and each after its own descriptor.
  // The last frame of a port reset is retracted by the flush token and the
  // others end with verdicts ahead of it, as at a real port.
  task automatic run_open_frames(int rounds);
    int orders[NP] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int ports[STREAMS] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int unsigned base[STREAMS];
    int heavy;
    int other;
    int count;
    seq_item_t last;
    port_verdicts = 1;
    start_streams(orders, ports);
    for (int s = 0; s < STREAMS; s++) base[s] = $urandom;
    for (int r = 0; r < rounds; r++) begin
      heavy = $urandom_range(0, CONFIGURED - 1);
      count = $urandom_range(PEND_DEPTH + 1, SOURCE_OPEN_MAX);
      for (int n = 0; n < count; n++) begin
        if ($urandom_range(0, 1)) begin
          other = $urandom_range(0, NP - 1);
          if (other != heavy) begin
            queue_frame(other, other, base[other], $urandom_range(0, 7) != 0);
            base[other] += ($urandom_range(0, 5) == 0) ? 2 : 1;
          end
        end
        queue_frame(heavy, heavy, base[heavy], $urandom_range(0, 7) != 0);
        base[heavy] += ($urandom_range(0, 5) == 0) ? 2 : 1;
      end

      // The other ports go first, so a source with one verdict order for all
      // ports would hold a verdict behind a refused descriptor here
      verdict_hold = $urandom_range(0, 20);
      for (int p = 0; p < NP; p++) if (p != heavy) release_verdicts(p);
      verdict_hold = $urandom_range(20, 80);
      if (r % 5 == 4) begin
        last = open_items[heavy].pop_back();
        release_verdicts(heavy);
        open_items[heavy].push_back(last);
        queue_flush(heavy);
      end else begin
        release_verdicts(heavy);
      end
      if (r % 8 == 7) wait_sequence_idle();
    end
    wait_sequence_idle();
    check(expected_samples.size() == 0, $sformatf("%0d samples missing", expected_samples.size()));
    check(max_source_open > SOURCE_OPEN_MAX, $sformatf(
          "at most %0d open frames of one port offered", max_source_open));
    $display("open frames: %0d refused cycles, up to %0d open frames of one port at the source",
             refusals, max_source_open);
    check_streams("open frames");
    port_verdicts = 0;
  endtask

  // Enables and bound ports change under traffic, with frames of three or four
  // generations in flight
  task automatic run_commits(int rounds);
    int orders[NP] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int ports[STREAMS] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int unsigned base[STREAMS];
    int unsigned seq;
    int port;
    int stream;
    int target;
    int commits = 0;
    start_streams(orders, ports);
    for (int s = 0; s < STREAMS; s++) base[s] = $urandom;
    for (int r = 0; r < rounds; r++) begin
      for (int s = 0; s < STREAMS; s++) begin
        unique case ($urandom_range(
            0, 9
        ))
          0: seq = base[s] + $urandom_range(2, 5);
          1: seq = base[s] - $urandom_range(1, 6);
          2: seq = base[s] - 1;
          default: seq = base[s];
        endcase
        if (seq - base[s] < 32'h8000_0000) base[s] = seq + 1;
        // Home port or the next one, so a rebind moves the tracked frames
        port = $urandom_range(0, 1) ? s : (s + 1) % NP;
        queue_frame(port, s, seq, $urandom_range(0, 7) != 0);
      end

      for (int p = 0; p < NP; p++) begin
        if (r % 9 == 8 && p == 3) begin
          queue_flush(p);
        end else if (open_items[p].size() >= $urandom_range(1, 3)) begin
          release_verdicts(p);
        end
      end

      // New settings for one to three streams, then a commit
      if (r % 2 == 1) begin
        for (int k = $urandom_range(1, 3); k > 0; k--) begin
          stream = $urandom_range(0, STREAMS - 1);
          if ($urandom_range(0, 1)) begin
            set_stream(stream, !cfg_enable[stream], cfg_port[stream], 0);
          end else begin
            set_stream(stream, cfg_enable[stream],
                       (cfg_port[stream] == stream) ? (stream + 1) % NP : stream, 0);
          end
        end

        // The slot of the new generation must hold nothing of G - 3
        target = int'(2'(generation + 1'b1));
        for (int p = 0; p < NP; p++) begin
          foreach (open_items[p][i]) begin
            if (open_items[p][i].gen % NUM_SLOTS == target) begin
              release_verdicts(p);
              break;
            end
          end
        end
        while (live_slot[target] != 0) @(negedge clk);
        do_commit();
        commits++;
      end
    end

    for (int p = 0; p < NP; p++) release_verdicts(p);
    wait_sequence_idle();
    check(expected_samples.size() == 0, $sformatf("%0d samples missing", expected_samples.size()));
    check(commits == rounds / 2, "every commit made");
    check(max_gens_held >= 3, $sformatf("at most %0d generations in flight", max_gens_held));
    $display("commits: %0d commits, up to %0d generations in flight", commits, max_gens_held);
    check_streams("commits");
  endtask

  // Low word latches the high word; LOST moves by large steps
  task automatic run_atomic();
    int orders[NP] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int ports[STREAMS] = '{0, -1, -1, -1, -1, -1, -1, -1};
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned total;
    int unsigned seq = 0;
    start_streams(orders, ports);
    total = 0;
    for (int step = 0; step < 8; step++) begin
      int unsigned jump = (step == 0) ? 0 : 32'h7FFF_FFF0 + step;
      seq += jump;
      queue_frame(0, 0, seq, 1);
      release_verdicts(0);
      wait_sequence_idle();
      seq += 1;
      total = stream_model[0].count[S_LOST];
      reg_read(R_STREAM_CNT + 16'(S_LOST * 8), low);
      // Move the counter again before the high word is read
      queue_frame(0, 0, seq + 32'h7000_0000, 1);
      seq += 32'h7000_0000 + 1;
      release_verdicts(0);
      wait_sequence_idle();
      reg_read(R_STREAM_CNT + 16'(S_LOST * 8 + 4), high);
      check({high, low} == total, $sformatf("atomic read %0h_%08h, expected %0h", high, low, total
            ));
      read_counter(R_STREAM_CNT + 16'(S_LOST * 8), total);
      check(total == stream_model[0].count[S_LOST], $sformatf(
            "lost %0h, model %0h", total, stream_model[0].count[S_LOST]));
    end
    check(stream_model[0].count[S_LOST] > 64'h1_0000_0000, "lost counter crossed 2^32");
    check_streams("atomic");
  endtask

  // Core reset in mid-traffic, an access in the first cycle after it
  task automatic run_reset();
    int orders[NP] = '{2, 3, 0, 1, 2, 3, 0, 1};
    int ports[STREAMS] = '{0, 1, 2, 3, 4, 5, 6, 7};
    longint unsigned value;
    start_streams(orders, ports);
    for (int r = 0; r < 12; r++) for (int s = 0; s < STREAMS; s++) send(make_frame(s, s, 300));
    repeat (250) @(negedge clk);
    check(port_busy[0] != 0, "reset must hit a frame in progress");
    rst_n = 1'b0;
    for (int p = 0; p < NP; p++) port_queue[p].delete();
    repeat (3) @(negedge clk);
    rst_n         = 1'b1;
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr  = BASE | 20'(R_LOCK_RUN);
    while (!reg_rsp.ready) @(negedge clk);
    check(reg_rsp.rdata == 32'd8 && !reg_rsp.error, "first access after reset");
    reg_req = '0;
    generation = '0;
    model_reset_lanes();
    wait_ports_idle();
    read_counter(R_LANE_CNT + 16'(L_CHECKED * 8), value);
    check(value == 0, "counters cleared by reset");
    check_lanes("after reset, idle");
    start_streams(orders, ports);
    for (int r = 0; r < 10; r++) for (int s = 0; s < STREAMS; s++) send(make_frame(s, s, 100 + r));
    wait_ports_idle();
    check_lanes("after reset");
  endtask

  // Register map details: errors, active slots, clear, reset values
  task automatic run_registers();
    logic [31:0] value;
    bit error;
    reg_read(R_LOCK_RUN, value);
    check(value == 8, "LOCK_RUN reset value");
    reg_read(R_LOCK_WINDOW, value);
    check(value == 64, "LOCK_WINDOW reset value");
    reg_read(R_LOCK_THRESHOLD, value);
    check(value == 8, "LOCK_THRESHOLD reset value");
    reg_access(1'b1, R_STATUS, 32'h1, value, error);
    check(error, "write to STATUS must fail");
    reg_access(1'b0, 16'h0020, 0, value, error);
    check(error, "unmapped offset must fail");
    reg_access(1'b0, R_STREAM_CNT + 16'h3C, 0, value, error);
    check(error, "HI word of EXPECTED must fail");
    reg_access(1'b1, R_ACTIVE, 32'h1, value, error);
    check(error, "write to an active slot must fail");
    set_stream(CONFIGURED - 1, 1, 5, 2);
    reg_read(R_STREAM + 16'(4 * (CONFIGURED - 1)), value);
    check(value == 32'h251, $sformatf("STREAM shadow read %h", value));
    do_commit();
    reg_read(R_ACTIVE + 16'(int'(generation[1:0]) * 256 + 4 * (CONFIGURED - 1)), value);
    check(value == 32'h251, $sformatf("STREAM active read %h", value));
    reg_read(R_ACTIVE + 16'(int'(2'(generation[1:0] + 1)) * 256 + 4 * (CONFIGURED - 1)), value);
    check(value == 32'h0, "other slot untouched");

    // The first stream number past the configured count has no registers
    reg_access(1'b0, R_STREAM + 16'(4 * CONFIGURED), 0, value, error);
    check(error, "read of STREAM past the configured streams must fail");
    reg_access(1'b1, R_STREAM + 16'(4 * CONFIGURED), 32'h1, value, error);
    check(error, "write of STREAM past the configured streams must fail");
    reg_access(1'b0, R_ACTIVE + 16'(4 * CONFIGURED), 0, value, error);
    check(error, "STREAM_ACTIVE past the configured streams must fail");
    reg_access(1'b0, R_STREAM_CNT + 16'(64 * CONFIGURED), 0, value, error);
    check(error, "counter of a stream past the configured streams must fail");
    reg_access(1'b0, R_STREAM_CNT + 16'(64 * CONFIGURED + 56), 0, value, error);
    check(error, "EXPECTED of a stream past the configured streams must fail");
  endtask

  // LOCK_RUN lowered from 24 to 4 at a later cycle of each frame, while the
  // lane acquires lock on a new error-free chain. Every lock must find the
  // reference on the received sequence, so no bit error is counted and each
  // chain locks once.
  task automatic run_lock_run_write(int rounds);
    int orders[NP] = '{3, 0, 0, 0, 0, 0, 0, 0};
    int ports[STREAMS] = '{0, -1, -1, -1, -1, -1, -1, -1};
    longint unsigned bits = 0;
    longint unsigned count[L_NUM];
    logic [31:0] status;
    probe_frame frame;
    start_streams(orders, ports);
    for (int r = 0; r < rounds; r++) begin
      reg_write(R_LOCK_RUN, 32'd24);
      // A sequence gap and a payload that does not continue, so the lane's
      // reference is off the new chain until a match run reloads it
      if (r != 0) tx_seq[0]++;
      tx_word[0] = {$urandom, $urandom} | 64'h1;
      frame = make_frame(0, 0, 400);
      bits += 8 * payload_bytes(frame.length);
      port_queue[0].push_back(frame);
      repeat (6 + r) @(negedge clk);
      reg_write(R_LOCK_RUN, 32'd4);
      wait_ports_idle();
      for (int k = 0; k < L_NUM; k++) read_counter(R_LANE_CNT + 16'(k * 8), count[k]);
      check(count[L_ERRORS] == 0, $sformatf(
            "round %0d: %0d error bits on an error-free chain", r, count[L_ERRORS]));
      check(count[L_GAINS] == longint'(r) + 1, $sformatf(
            "round %0d: %0d lock gains, expected %0d", r, count[L_GAINS], r + 1));
      check(count[L_LOSSES] == longint'(r), $sformatf(
            "round %0d: %0d lock losses, expected %0d", r, count[L_LOSSES], r));
      check(count[L_RESEEDS] == longint'(r) + 1 && count[L_FRAMES] == longint'(r) + 1,
            $sformatf("round %0d: %0d reseeds, %0d frames", r, count[L_RESEEDS], count[L_FRAMES]));
      check(count[L_CHECKED] + count[L_UNLOCKED] == bits, $sformatf(
            "round %0d: %0d checked and %0d unlocked bits, %0d sent", r, count[L_CHECKED],
            count[L_UNLOCKED], bits));
      reg_read(R_STATUS, status);
      check(status[0], $sformatf("round %0d: lane 0 not locked", r));
    end
  endtask

  // Edges of the verdicts and of the CONTROL write, each taken as the value
  // of cycle at the edge
  int          verdict_edges[$];
  int          control_edge;
  bit          control_seen = 0;

  always @(posedge clk) begin
    if (pvrd_valid && pvrd_ready && manual_drive) verdict_edges.push_back(cycle);
    if (reg_req.valid && reg_req.write && reg_req.addr[15:0] == R_CONTROL) begin
      if (!control_seen) control_edge = cycle;
      control_seen = 1;
    end else if (!reg_req.valid) begin
      control_seen = 0;
    end
  end

  // Model of a restart, with or without a clear in the same write
  function automatic void restart_model(bit clear);
    stream_model[0].started = 0;
    if (clear) for (int k = 0; k < S_NUM; k++) stream_model[0].count[k] = 0;
  endfunction

  // A RESTART write at every offset across a run of verdicts of one stream,
  // one per cycle. Each frame skips two numbers, so only the first frame
  // of the restarted stream counts no loss. The restart applies to the
  // frames whose verdicts are taken from the third cycle before the write's
  // acceptance on. With clear set the write also sets CLEAR, and the
  // counters must hold the counts of the restarted frames alone.
  task automatic run_restart_edge(int frames, bit clear);
    int orders[NP] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int ports[STREAMS] = '{0, -1, -1, -1, -1, -1, -1, -1};
    int unsigned seq;
    seq_item_t items[$];
    logic [31:0] status;
    bit write_done;
    start_streams(orders, ports);
    seq = $urandom;
    queue_frame(0, 0, seq, 1);
    release_verdicts(0);
    wait_sequence_idle();
    for (int offset = 0; offset < frames + 6; offset++) begin
      int next_desc = 0;
      int next_verdict = 0;
      bit desc_take;
      bit verdict_take;
      bit restarted = 0;
      items.delete();
      for (int n = 0; n < frames; n++) begin
        seq += 3;
        items.push_back(make_item(0, 0, seq, 1));
        live_slot[items[n].gen%NUM_SLOTS]++;
      end
      verdict_edges.delete();
      collect_samples = 1;
      manual_drive = 1;
      write_done = 0;
      fork
        begin
          repeat (offset) @(negedge clk);
          reg_write(R_CONTROL, clear ? 32'h101 : 32'h100);
          write_done = 1;
        end
      join_none
      while (next_verdict < frames) begin
        @(negedge clk);
        pdesc_valid = next_desc < frames;
        if (pdesc_valid) pdesc = desc_of(items[next_desc]);
        pvrd_valid = next_verdict < next_desc;
        if (pvrd_valid) pvrd = verdict_of(items[next_verdict]);
        #0.5;
        desc_take    = pdesc_valid && pdesc_ready;
        verdict_take = pvrd_valid && pvrd_ready;
        @(posedge clk);
        if (desc_take) next_desc++;
        if (verdict_take) next_verdict++;
      end
      @(negedge clk);
      pdesc_valid = 1'b0;
      pvrd_valid  = 1'b0;
      manual_drive = 0;
      wait (write_done);
      repeat (30) @(negedge clk);
      collect_samples = 0;

      // Model in verdict order, the restart placed by the edges
      for (int n = 0; n < frames; n++) begin
        if (!restarted && verdict_edges[n] >= control_edge - 3) begin
          restart_model(clear);
          restarted = 1;
        end
        model_sequence(items[n], 0);
      end
      if (!restarted) restart_model(clear);
      check(collected_samples.size() == frames, $sformatf(
            "offset %0d: %0d samples for %0d frames", offset, collected_samples.size(), frames));
      while (collected_samples.size() != 0) compare_sample(collected_samples.pop_front());
      check(verdict_edges[frames-1] - verdict_edges[0] == frames - 1, $sformatf(
            "offset %0d: verdicts not taken one per cycle", offset));
      reg_read(R_STATUS, status);
      check(status[8] == stream_model[0].started, $sformatf(
            "offset %0d: STARTED %0d, model %0d", offset, status[8], stream_model[0].started));
      check_streams($sformatf("restart offset %0d", offset));
    end
  endtask

  // A CLEAR write at every offset around a flush token that retracts a full
  // port queue. The retracted frames count as if their verdicts were taken
  // one per cycle, oldest first, from the cycle of the token, so FLUSHED
  // holds those placed from the third cycle before the write on.
  task automatic run_flush_clear(int offsets);
    int orders[NP] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int ports[STREAMS] = '{0, -1, -1, -1, -1, -1, -1, -1};
    int unsigned seq;
    seq_item_t items[$];
    seq_item_t token;
    bit write_done;
    int taken;
    start_streams(orders, ports);
    seq = $urandom;
    for (int offset = 0; offset < offsets; offset++) begin
      int retracted_after;
      items.delete();
      for (int n = 0; n < PEND_DEPTH; n++) begin
        items.push_back(make_item(0, 0, seq, 1));
        live_slot[items[n].gen%NUM_SLOTS]++;
        seq++;
      end
      manual_drive = 1;
      taken = 0;
      while (taken < PEND_DEPTH) begin
        @(negedge clk);
        pdesc       = desc_of(items[taken]);
        pdesc_valid = 1'b1;
        #0.5;
        if (pdesc_ready) taken++;
        @(posedge clk);
      end
      @(negedge clk);
      pdesc_valid = 1'b0;
      repeat (4) @(negedge clk);

      verdict_edges.delete();
      write_done = 0;
      fork
        begin
          repeat (offset) @(negedge clk);
          reg_write(R_CONTROL, 32'h1);
          write_done = 1;
        end
      join_none
      token       = make_item(0, 0, 0, 0);
      token.flush = 1;
      repeat (8) @(negedge clk);
      pvrd       = verdict_of(token);
      pvrd_valid = 1'b1;
      #0.5;
      while (!pvrd_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(negedge clk);
      pvrd_valid   = 1'b0;
      manual_drive = 0;
      wait (write_done);
      repeat (30) @(negedge clk);

      retracted_after = 0;
      for (int n = 0; n < PEND_DEPTH; n++) begin
        if (verdict_edges[0] + n >= control_edge - 3) retracted_after++;
      end
      for (int k = 0; k < S_NUM; k++) stream_model[0].count[k] = 0;
      stream_model[0].count[S_FLUSHED] = retracted_after;
      check_streams($sformatf("flush and clear, offset %0d", offset));
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string mode;
    int seed;
    int rounds;
    int clear_too;
    if (!$value$plusargs("mode=%s", mode)) mode = "orders";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    if (!$value$plusargs("stall=%d", stall_mode)) stall_mode = 0;
    if (!$value$plusargs("clear=%d", clear_too)) clear_too = 0;
    void'($urandom(seed));
    model_reset_lanes();
    model_run       = 8;
    model_window    = 64;
    model_threshold = 8;
    for (int s = 0; s < STREAMS; s++) begin
      stream_model[s].started  = 0;
      stream_model[s].expected = 0;
      stream_model[s].window   = '0;
      for (int k = 0; k < S_NUM; k++) stream_model[s].count[k] = 0;
    end
    for (int p = 0; p < NP; p++) tag_next[p] = 0;
    desc_sent       = 0;
    desc_queued     = 0;
    flushes_queued  = 0;
    flushes_sent    = 0;
    samples_seen    = 0;
    max_gens_held   = 0;
    refusals        = 0;
    max_source_open = 0;
    fork
      drive_descriptors();
      drive_verdicts();
    join_none
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    unique case (mode)
      "orders":    run_orders(rounds);
      "alias":     run_alias(rounds);
      "first":     run_first_word();
      "burst":     run_burst();
      "cut":       run_cut();
      "partial_tail": run_partial_tail();
      "sequence":  run_sequence(rounds);
      "commits":   run_commits(rounds);
      "open":      run_open_frames(rounds);
      "atomic":    run_atomic();
      "registers": run_registers();
      "reset":     run_reset();
      "lock_run":  run_lock_run_write(rounds);
      "restart":   run_restart_edge(rounds, clear_too != 0);
      "flush_clear": run_flush_clear(rounds);
      default:     check(0, {"unknown mode ", mode});
    endcase

    $display("%0d checks, %0d samples, %0d errors", checks, samples_seen, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
