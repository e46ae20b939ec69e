// ============================================================================
// tb_dma.sv : record DMA against an AXI4 memory model and a host
// ============================================================================

module tb_dma;

  import gsb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int RINGS = CFG.dma_rings;
  localparam int STAGE = CFG.dma_stage_records;
  localparam int MAX_OUTSTANDING = CFG.dma_outstanding;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int EARLY_BURSTS = 8;  // bursts with data ahead of their address
  localparam int READ_AHEAD_RECORDS = 2;  // read from staging ahead of wready

  // Register map, written from the register section
  localparam logic [19:0] BLOCK = 20'hB0000;
  localparam logic [19:0] DMA_CONTROL = BLOCK + 20'h000;
  localparam logic [19:0] DMA_STATUS = BLOCK + 20'h004;
  localparam logic [19:0] DMA_IRQ_STATUS = BLOCK + 20'h008;
  localparam logic [19:0] DMA_STRAY = BLOCK + 20'h00C;

  localparam logic [19:0] R_CONTROL = 20'h00;
  localparam logic [19:0] R_SIZE = 20'h04;
  localparam logic [19:0] R_BASE_LO = 20'h08;
  localparam logic [19:0] R_BASE_HI = 20'h0C;
  localparam logic [19:0] R_WRITE_INDEX = 20'h10;
  localparam logic [19:0] R_READ_INDEX = 20'h14;
  localparam logic [19:0] R_FLUSH = 20'h18;
  localparam logic [19:0] R_IRQ_COUNT = 20'h1C;
  localparam logic [19:0] R_IRQ_TIMEOUT = 20'h20;
  localparam logic [19:0] R_RECORD_NUMBER = 20'h24;
  localparam logic [19:0] R_WRITTEN_LO = 20'h30;
  localparam logic [19:0] R_WRITTEN_HI = 20'h34;
  localparam logic [19:0] R_DROP_FULL = 20'h38;
  localparam logic [19:0] R_DROP_STAGING = 20'h3C;
  localparam logic [19:0] R_DROP_STOPPED = 20'h40;
  localparam logic [19:0] R_ERRORS = 20'h44;

  // Edges from the register section: a request reaches the ring check at the
  // fourth edge after the one that takes it, its drop is counted one edge
  // later, and a write response is counted one edge after its handshake.
  localparam int BURST_RECORDS = 8;
  localparam int RING_CHECK_EDGES = 4;
  localparam int DROP_COUNT_EDGES = RING_CHECK_EDGES + 1;
  localparam int RESPONSE_COUNT_EDGES = 1;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  function automatic logic [19:0] ring_reg(int ring, logic [19:0] offset);
    return BLOCK + 20'h100 + 20'(ring) * 20'h100 + offset;
  endfunction

  // --------------------------------------------------------------------------
  // Clock, reset and checks
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;
  string test_name;

  always #1.0 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors < 40) $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  gsb_reg_req_t                    reg_req = '0;
  gsb_reg_rsp_t                    reg_rsp;
  gsb_time_t                       wall_offset      [2**EPOCH_W];
  logic                            dma_valid = 1'b0;
  gsb_dma_req_t                    dma_req = '0;
  logic                            awvalid;
  logic                            awready = 1'b0;
  logic         [    AXI_ID_W-1:0] awid;
  logic         [  AXI_ADDR_W-1:0] awaddr;
  logic         [             7:0] awlen;
  logic         [             2:0] awsize;
  logic         [             1:0] awburst;
  logic                            wvalid;
  logic                            wready = 1'b0;
  logic         [  AXI_DATA_W-1:0] wdata;
  logic         [AXI_DATA_W/8-1:0] wstrb;
  logic                            wlast;
  logic                            bvalid = 1'b0;
  logic                            bready;
  logic         [    AXI_ID_W-1:0] bid = '0;
  logic         [             1:0] bresp = '0;
  gsb_irq_src_t                    irq_src;

  gsb_dma #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .wall_offset  (wall_offset),
      .dma_valid    (dma_valid),
      .dma_req      (dma_req),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .irq_src      (irq_src)
  );

  // --------------------------------------------------------------------------
  // Requests and predicted records
  // --------------------------------------------------------------------------

  gsb_time_t         offsets     [2**EPOCH_W];
  logic      [255:0] predicted   [int];  // by request id, record number zero
  int                request_ring[int];
  int                next_id = 1;
  int                sent        [     RINGS];

  assign wall_offset = offsets;

  function automatic logic [255:0] predict(gsb_dma_req_t request);
    logic [63:0] word[4];
    gsb_sample_t s;
    logic [79:0] wall;
    s = request.sample;
    wall = s.end_ts.u + offsets[s.end_ts.epoch];
    word[0] = 64'(unsigned'(s.latency)) | (64'(s.source) << 32) | (64'(s.gen) << 40) |
        (64'(s.start_gen) << 48) | (64'(s.step) << 56) | (64'(s.start_locked) << 57) |
        (64'(s.end_locked) << 58) | (64'(s.source >= 16) << 59);
    word[1] = wall[63:0];
    word[2] = 64'(s.start_tag) | (64'(s.end_tag) << 8) | (64'(s.start_port) << 16) |
        (64'(s.end_port) << 19) | (64'(s.end_ts.epoch) << 22) | (64'(request.interval) << 24);
    word[3] = 64'(s.seq);
    return {word[3], word[2], word[1], word[0]};
  endfunction

  function automatic gsb_dma_req_t make_request(int ring, int id);
    gsb_dma_req_t r;
    r                      = '0;
    r.ring                 = RING_W'(ring);
    r.interval             = INTERVAL_W'($urandom);
    r.sample.source        = SOURCE_W'($urandom_range(0, 23));
    r.sample.latency       = $urandom;
    r.sample.gen           = GEN_W'($urandom);
    r.sample.start_gen     = GEN_W'($urandom);
    r.sample.step          = 1'($urandom);
    r.sample.start_locked  = 1'($urandom);
    r.sample.end_locked    = 1'($urandom);
    r.sample.start_port    = PORT_W'($urandom);
    r.sample.end_port      = PORT_W'($urandom);
    r.sample.start_tag     = TAG_W'($urandom);
    r.sample.end_tag       = TAG_W'($urandom);
    r.sample.seq           = SEQ_W'(id);
    r.sample.end_ts.u      = {16'($urandom), $urandom, $urandom};
    r.sample.end_ts.epoch  = EPOCH_W'($urandom);
    r.sample.end_ts.locked = 1'($urandom);
    return r;
  endfunction

  // Send count requests to rings picked from ring_mask, gap cycles apart (gap
  // below 0 picks 0 to -gap at random)
  task automatic send(int count, int ring_mask, int gap);
    for (int n = 0; n < count; n++) begin
      int ring;
      int wait_cycles;
      gsb_dma_req_t r;
      do ring = $urandom_range(0, RINGS - 1); while (!ring_mask[ring]);
      r = make_request(ring, next_id);
      predicted[next_id]    = predict(r);
      request_ring[next_id] = ring;
      next_id++;
      sent[ring]++;
      dma_valid = 1'b1;
      dma_req   = r;
      @(negedge clk);
      dma_valid   = 1'b0;
      wait_cycles = (gap >= 0) ? gap : $urandom_range(0, -gap);
      repeat (wait_cycles) @(negedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // AXI4 memory model
  // --------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int              len;
    int              id;
    int              beats;
    int              burst_number;
  } aw_entry_t;

  typedef struct {
    int         due;
    logic [1:0] resp;
    int         records;
    bit         stale;
  } b_entry_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_DATA_W/8-1:0] strobe;
    logic last;
  } beat_entry_t;

  logic            [          63:0] memory                 [longint unsigned];
  aw_entry_t                        data_queue             [    $];
  beat_entry_t                      early_beats            [    $];
  b_entry_t                         response_queue         [RINGS]            [$];

  // Model settings
  int                               aw_ready_pct = 100;
  int                               w_ready_pct = 100;
  int                               latency_min = 480;
  int                               latency_jitter = 0;
  bit                               aw_hold = 1'b0;
  bit                               w_hold = 1'b0;
  int                               aw_wait = 0;  // 1: for wvalid, 2: for the whole burst
  int                               error_ring = -1;
  int                               error_burst = 0;
  bit                               error_every = 1'b0;
  logic            [           1:0] error_resp = SLVERR;
  int                               stray_at = -1;
  int                               stray_ring = 0;

  // Model observations
  int                               bursts_issued          [RINGS];
  int                               bursts_outstanding = 0;
  int                               max_outstanding = 0;
  int                               stale_responses = 0;
  int                               responses              [RINGS];
  int                               last_aw_cycle          [RINGS];
  int                               last_aw_len            [RINGS];
  int                               last_b_cycle           [RINGS];
  bit                               b_presented = 1'b0;
  bit                               stray_presented = 1'b0;
  int                               last_stray_cycle = -1;
  int                               last_handshake_cycle = 0;
  int                               early_beat_total = 0;
  int                               early_burst_total = 0;
  int                               early_burst_peak = 0;

  // Ring state known to the model, for address checks and moderation
  longint unsigned                  ring_base              [RINGS];
  int                               ring_log2              [RINGS];
  bit                               ring_enabled           [RINGS];
  bit                               ring_stopped           [RINGS];
  int                               irq_count_set          [RINGS];
  int                               pending_written        [RINGS];
  int                               expected_events        [RINGS];
  int                               written_total          [RINGS];
  int                               failed_burst_records   [RINGS];
  longint unsigned                  next_burst_address     [RINGS];

  logic                             awvalid_prev = 1'b0;
  logic                             awready_prev = 1'b0;
  logic            [AXI_ADDR_W-1:0] awaddr_prev;
  logic                             wvalid_prev = 1'b0;
  logic                             wready_prev = 1'b0;
  logic            [AXI_DATA_W-1:0] wdata_prev;

  // One beat into the oldest addressed burst still short of data
  task automatic write_beat(beat_entry_t beat);
    longint unsigned address;
    address = data_queue[0].addr + 64'(data_queue[0].beats) * 16;
    check(beat.strobe == '1, "wstrb not all ones");
    check(beat.last == (data_queue[0].beats == data_queue[0].len), "wlast misplaced");
    memory[address>>3]     = beat.data[63:0];
    memory[(address>>3)+1] = beat.data[127:64];
    data_queue[0].beats++;
    if (data_queue[0].beats == data_queue[0].len + 1) begin
      b_entry_t b;
      b.due     = cycle + latency_min + $urandom_range(0, latency_jitter);
      b.records = (data_queue[0].len + 1) / 2;
      b.stale   = 1'b0;
      b.resp    = OKAY;
      if (data_queue[0].id == error_ring &&
          (error_every || data_queue[0].burst_number == error_burst)) begin
        b.resp = error_resp;
      end
      response_queue[data_queue[0].id].push_back(b);
      void'(data_queue.pop_front());
    end
  endtask

  // Beats taken ahead of every address wait here, and the next burst address
  // takes them in order. The queue holds beats only while no addressed burst
  // is short of data.
  function automatic int early_bursts();
    int count;
    count = 0;
    foreach (early_beats[k]) count += int'(early_beats[k].last);
    if (early_beats.size() != 0 && !early_beats[$].last) count++;
    return count;
  endfunction

  function automatic bit early_burst_complete();
    foreach (early_beats[k]) if (early_beats[k].last) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      // A burst without all its data is lost with the reset, and responses
      // already owed are still delivered after it.
      check(!awvalid && !wvalid && !bready, "AXI valid or bready during reset");
      bursts_outstanding = 0;
      data_queue.delete();
      early_beats.delete();
      for (int r = 0; r < RINGS; r++) begin
        foreach (response_queue[r][k]) response_queue[r][k].stale = 1'b1;
      end
      awvalid_prev = 1'b0;
      wvalid_prev  = 1'b0;
    end else begin
      // Stability of held channels
      if (awvalid_prev && !awready_prev) begin
        check(awvalid && awaddr == awaddr_prev, "awvalid dropped or awaddr changed before awready");
      end
      if (wvalid_prev && !wready_prev) begin
        check(wvalid && wdata == wdata_prev, "wvalid dropped or wdata changed before wready");
      end

      // Address channel. With aw_wait set, awready waits for the first beat
      // or for the whole data of the next burst, as AXI4 lets a slave do.
      awready = !aw_hold && ($urandom_range(1, 100) <= aw_ready_pct);
      if (aw_wait == 1) begin
        awready &= early_beats.size() != 0 || (data_queue.size() == 0 && wvalid);
      end else if (aw_wait == 2) begin
        awready &= early_burst_complete();
      end
      if (awvalid && awready) begin
        aw_entry_t e;
        int records;
        e.addr  = awaddr;
        e.len   = awlen;
        e.id    = awid;
        e.beats = 0;
        check(int'(awid) < RINGS, "awid out of range");
        check(awsize == 3'd4, $sformatf("awsize %0d", awsize));
        check(awburst == 2'b01, "awburst not INCR");
        check(awlen[0] == 1'b1 && awlen <= 8'd15, $sformatf("awlen %0d", awlen));
        check(awaddr[4:0] == 5'd0, "awaddr not on a record");
        check((awaddr & 64'hFF) + (64'(awlen) + 1) * 16 <= 64'd256, "burst crosses 256 bytes");
        check((awaddr & 64'hFFF) + (64'(awlen) + 1) * 16 <= 64'd4096, "burst crosses 4 KB");
        records = (int'(awlen) + 1) / 2;
        if (int'(awid) < RINGS) begin
          longint unsigned top;
          top = ring_base[awid] + (longint'(32) << ring_log2[awid]);
          check(awaddr >= ring_base[awid] && awaddr + 64'(records) * 32 <= top, $sformatf(
                "burst at %h outside ring %0d", awaddr, awid));
          check(awaddr == next_burst_address[awid], $sformatf(
                "ring %0d burst at %h, expected %h", awid, awaddr, next_burst_address[awid]));
          next_burst_address[awid] = (awaddr + 64'(records) * 32 == top) ? ring_base[awid] :
              awaddr + 64'(records) * 32;
          bursts_issued[awid]++;
          e.burst_number      = bursts_issued[awid];
          last_aw_cycle[awid] = cycle;
          last_aw_len[awid]   = awlen;
        end
        data_queue.push_back(e);
        bursts_outstanding++;
        if (bursts_outstanding > max_outstanding) max_outstanding = bursts_outstanding;
        check(bursts_outstanding <= MAX_OUTSTANDING, "more than 32 bursts outstanding");
        if (early_beats.size() != 0) early_burst_total++;
        while (early_beats.size() != 0 && data_queue.size() != 0) begin
          write_beat(early_beats.pop_front());
        end
        last_handshake_cycle = cycle;
      end

      // Data channel, in address order, ahead of the address or after it
      wready = !w_hold && ($urandom_range(1, 100) <= w_ready_pct);
      if (wvalid && wready) begin
        beat_entry_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        if (data_queue.size() == 0) begin
          early_beats.push_back(beat);
          check(early_bursts() <= EARLY_BURSTS, $sformatf(
                "data of %0d bursts ahead of their addresses", early_bursts()));
          if (early_bursts() > early_burst_peak) early_burst_peak = early_bursts();
          early_beat_total++;
        end else begin
          write_beat(beat);
        end
        last_handshake_cycle = cycle;
      end

      // Response channel, any ID whose oldest response is due
      if (!b_presented) begin
        int candidates[$];
        candidates.delete();
        for (int r = 0; r < RINGS; r++) begin
          if (response_queue[r].size() != 0 && response_queue[r][0].due <= cycle) begin
            candidates.push_back(r);
          end
        end
        bvalid = 1'b0;
        if (candidates.size() != 0) begin
          int pick;
          pick        = candidates[$urandom_range(0, candidates.size()-1)];
          bvalid      = 1'b1;
          bid         = AXI_ID_W'(pick);
          bresp       = response_queue[pick][0].resp;
          b_presented = 1'b1;
        end else if (stray_at == cycle) begin
          bvalid          = 1'b1;
          bid             = AXI_ID_W'(stray_ring);
          bresp           = OKAY;
          b_presented     = 1'b1;
          stray_presented = 1'b1;
        end
      end
      if (bvalid && bready && stray_presented) begin
        b_presented      = 1'b0;
        stray_presented  = 1'b0;
        last_stray_cycle = cycle;
      end else if (bvalid && bready) begin
        b_entry_t b;
        int r;
        r = int'(bid);
        b = response_queue[r].pop_front();
        b_presented = 1'b0;
        if (b.stale) begin
          stale_responses++;
        end else begin
          bursts_outstanding--;
          responses[r]++;
          last_b_cycle[r] = cycle;
          if (ring_enabled[r] && !ring_stopped[r]) begin
            if (b.resp[1]) begin
              ring_stopped[r] = 1'b1;
              failed_burst_records[r] = b.records;
            end else begin
              written_total[r] += b.records;
              pending_written[r] += b.records;
              if (irq_count_set[r] != 0 && pending_written[r] >= irq_count_set[r]) begin
                expected_events[r]++;
                pending_written[r] = 0;
              end
            end
          end
        end
      end
    end

    awvalid_prev = awvalid;
    awready_prev = awready;
    awaddr_prev  = awaddr;
    wvalid_prev  = wvalid;
    wready_prev  = wready;
    wdata_prev   = wdata;
  end

  // Write channel watchdog, armed by the runs whose slave waits for data
  int stall_limit = 0;
  always @(negedge clk) begin
    if (rst_n && stall_limit != 0 && (awvalid || wvalid) &&
        cycle - last_handshake_cycle > stall_limit) begin
      $display("TEST FAILED: no write handshake for %0d cycles, awvalid %0d wvalid %0d",
               stall_limit, awvalid, wvalid);
      $finish;
    end
  end

  // Interrupt pulses
  int irq_pulses = 0;
  int irq_cycles[$];
  gsb_irq_src_t irq_other;
  always @(negedge clk) begin
    if (rst_n) begin
      if (irq_src.dma_ring) begin
        irq_pulses++;
        irq_cycles.push_back(cycle);
      end
      irq_other          = irq_src;
      irq_other.dma_ring = 1'b0;
      check(irq_other == '0, "irq_src field other than dma_ring");
    end
  end

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------

  task automatic reg_access(bit write, logic [19:0] address, logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    int waited;
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = address;
    reg_req.wdata = data;
    waited        = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!reg_rsp.ready && waited < REG_TIMEOUT);
    check(reg_rsp.ready, $sformatf("no register response at %h", address));
    rdata         = reg_rsp.rdata;
    error         = reg_rsp.error;
    reg_req.valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic reg_write(logic [19:0] address, logic [31:0] data, bit expect_error = 1'b0);
    logic [31:0] unused;
    bit error;
    reg_access(1'b1, address, data, unused, error);
    check(error == expect_error, $sformatf(
          "write %h: error %0d, expected %0d", address, error, expect_error));
  endtask

  task automatic reg_read(logic [19:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    reg_access(1'b0, address, '0, data, error);
    check(error == expect_error, $sformatf(
          "read %h: error %0d, expected %0d", address, error, expect_error));
  endtask

  function automatic int read_value(logic [31:0] data);
    return int'(data);
  endfunction

  // --------------------------------------------------------------------------
  // Host
  // --------------------------------------------------------------------------

  int host_read_index[RINGS];
  int expected_number[RINGS];
  int last_id[RINGS];
  int consumed_ids[RINGS][$];
  bit host_stop = 1'b0;
  bit host_pause[RINGS];
  int host_delay = 0;
  bit host_index_high = 1'b0;

  function automatic int ring_size(int ring);
    return 1 << ring_log2[ring];
  endfunction

  task automatic program_ring(int ring, longint unsigned base, int log2_size, int flush,
                              int irq_count = 0, int irq_timeout = 0);
    ring_base[ring] = base;
    next_burst_address[ring] = base;
    ring_log2[ring] = log2_size;
    reg_write(ring_reg(ring, R_SIZE), 32'(log2_size));
    reg_write(ring_reg(ring, R_BASE_LO), base[31:0]);
    reg_write(ring_reg(ring, R_BASE_HI), base[63:32]);
    reg_write(ring_reg(ring, R_FLUSH), 32'(flush));
    reg_write(ring_reg(ring, R_IRQ_COUNT), 32'(irq_count));
    reg_write(ring_reg(ring, R_IRQ_TIMEOUT), 32'(irq_timeout));
    irq_count_set[ring]   = irq_count;
    host_read_index[ring] = 0;
    expected_number[ring] = 0;
    last_id[ring]         = 0;
    pending_written[ring] = 0;
    ring_stopped[ring]    = 1'b0;
    ring_enabled[ring]    = 1'b1;
    reg_write(ring_reg(ring, R_CONTROL), 32'd1);
  endtask

  task automatic check_record(int ring, int index);
    longint unsigned address;
    logic [255:0] record;
    logic [255:0] expected;
    int id;
    int number;
    address = ring_base[ring] + 64'((index % ring_size(ring)) * 32);
    for (int w = 0; w < 4; w++) begin
      if (!memory.exists((address >> 3) + w)) begin
        check(0, $sformatf("ring %0d index %0d never written", ring, index));
        record[64*w+:64] = '0;
      end else begin
        record[64*w+:64] = memory[(address>>3)+w];
      end
    end
    id     = int'(record[223:192]);
    number = int'(record[255:224]);
    check(number == expected_number[ring], $sformatf(
          "ring %0d index %0d record number %0d, expected %0d",
          ring,
          index,
          number,
          expected_number[ring]
          ));
    check((number % (2 * ring_size(ring))) == index, $sformatf(
          "ring %0d record number %0d at index %0d", ring, number, index));
    if (!predicted.exists(id)) begin
      check(0, $sformatf("ring %0d index %0d holds unknown request %0d", ring, index, id));
    end else begin
      check(request_ring[id] == ring, $sformatf("request %0d in ring %0d", id, ring));
      check(id > last_id[ring], $sformatf("ring %0d request %0d after %0d", ring, id, last_id[ring]
            ));
      expected = predicted[id];
      expected[255:224] = 32'(number);
      check(record == expected, $sformatf(
            "ring %0d request %0d record %h, expected %h", ring, id, record, expected));
    end
    consumed_ids[ring].push_back(id);
    last_id[ring] = id;
    expected_number[ring]++;
  endtask

  // Read every ring's new records and return the read index
  task automatic host_pass();
    for (int r = 0; r < RINGS; r++) begin
      logic [31:0] value;
      int write_index;
      if (!ring_enabled[r] || host_pause[r]) continue;
      reg_read(ring_reg(r, R_WRITE_INDEX), value);
      write_index = read_value(value);
      if (write_index == host_read_index[r]) continue;
      while (host_read_index[r] != write_index) begin
        check_record(r, host_read_index[r]);
        host_read_index[r] = (host_read_index[r] + 1) % (2 * ring_size(r));
      end
      repeat (host_delay) @(negedge clk);
      if (host_index_high) begin
        // A free-running read index, with bits above 2S - 1 that the ring
        // check ignores
        int span;
        int written_index;
        span = 2 * ring_size(r);
        written_index = host_read_index[r] + span * $urandom_range(0, (1 << 21) / span - 1);
        reg_write(ring_reg(r, R_READ_INDEX), 32'(written_index));
        reg_read(ring_reg(r, R_READ_INDEX), value);
        check(int'(value) == written_index, $sformatf(
              "ring %0d READ_INDEX %h, written %h", r, value, written_index));
      end else begin
        reg_write(ring_reg(r, R_READ_INDEX), 32'(host_read_index[r]));
      end
    end
  endtask

  task automatic host_loop();
    while (!host_stop) begin
      host_pass();
      @(negedge clk);
    end
  endtask

  // Wait until every enabled ring has written all it accepted
  task automatic drain(int limit = 20000);
    int start;
    bit done;
    start = cycle;
    do begin
      logic [31:0] status;
      host_pass();
      done = 1'b1;
      reg_read(DMA_STATUS, status);
      if (status[21:16] != '0) done = 1'b0;
      for (int r = 0; r < RINGS; r++) begin
        logic [31:0] number;
        if (!ring_enabled[r] || ring_stopped[r]) continue;
        reg_read(ring_reg(r, R_RECORD_NUMBER), number);
        if (read_value(number) != expected_number[r]) done = 1'b0;
      end
      repeat (8) @(negedge clk);
    end while (!done && cycle - start < limit);
    check(done, "rings did not drain");
  endtask

  task automatic read_counters(int ring, output int written_lo, output int full, output int staging,
                               output int stopped, output int errs);
    logic [31:0] value;
    logic [31:0] high;
    reg_read(ring_reg(ring, R_WRITTEN_LO), value);
    written_lo = read_value(value);
    reg_read(ring_reg(ring, R_WRITTEN_HI), high);
    check(high == '0, "WRITTEN_HI not zero");
    reg_read(ring_reg(ring, R_DROP_FULL), value);
    full = read_value(value);
    reg_read(ring_reg(ring, R_DROP_STAGING), value);
    staging = read_value(value);
    reg_read(ring_reg(ring, R_DROP_STOPPED), value);
    stopped = read_value(value);
    reg_read(ring_reg(ring, R_ERRORS), value);
    errs = read_value(value);
  endtask

  // Every request is written once or counted as dropped
  int total_written = 0;
  int total_dropped = 0;
  task automatic check_accounting(bit expect_no_drop);
    for (int r = 0; r < RINGS; r++) begin
      int written;
      int full;
      int staging;
      int stopped;
      int errs;
      read_counters(r, written, full, staging, stopped, errs);
      check(written == written_total[r], $sformatf(
            "ring %0d WRITTEN %0d, model %0d", r, written, written_total[r]));
      check(written == consumed_ids[r].size(), $sformatf(
            "ring %0d WRITTEN %0d, host read %0d", r, written, consumed_ids[r].size()));
      check(sent[r] == written + full + staging + stopped + failed_burst_records[r], $sformatf(
            "ring %0d sent %0d, written %0d, dropped %0d %0d %0d, failed %0d",
            r,
            sent[r],
            written,
            full,
            staging,
            stopped,
            failed_burst_records[r]
            ));
      if (expect_no_drop) begin
        check(full + staging + stopped == 0, $sformatf(
              "ring %0d dropped %0d %0d %0d", r, full, staging, stopped));
      end
      $display(
          "ring %0d: sent %0d written %0d drop_full %0d drop_staging %0d drop_stopped %0d errors %0d",
          r, sent[r], written, full, staging, stopped, errs);
      total_written += written;
      total_dropped += full + staging + stopped;
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  // Reset is driven between clock edges, so the model and the first register
  // access after it see a settled value.
  task automatic apply_reset(int cycles);
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic start_up();
    for (int e = 0; e < 2 ** EPOCH_W; e++) begin
      offsets[e] = {16'($urandom), $urandom, $urandom};
    end
    for (int r = 0; r < RINGS; r++) begin
      sent[r] = 0;
      host_pause[r] = 1'b0;
      ring_enabled[r] = 1'b0;
      failed_burst_records[r] = 0;
      ring_base[r] = 0;
      ring_log2[r] = 3;
    end
    apply_reset(5);
  endtask

  // Bases are random, and rings 1 and 3 sit just below a carry into address
  // bits 22 and 44, where the address adder changes segment.
  task automatic program_all(int log2_min, int log2_max, int flush);
    for (int r = 0; r < RINGS; r++) begin
      longint unsigned base;
      base = {$urandom, $urandom} & ~64'hFF;
      if (r == 1) base[21:8] = '1;
      if (r == 3) base[43:8] = '1;
      program_ring(r, base, $urandom_range(log2_min, log2_max), flush);
    end
  endtask

  task automatic test_traffic(int count, int gap, int log2_min, int log2_max, bit no_drop);
    program_all(log2_min, log2_max, 64);
    fork
      host_loop();
      begin
        send(count, 4'hF, gap);
        host_stop = 1'b1;
      end
    join
    drain();
    check_accounting(no_drop);
  endtask

  task automatic test_clear();
    int written;
    int full;
    int staging;
    int stopped;
    int errs;
    logic [31:0] value;
    reg_write(DMA_CONTROL, 32'h1);
    reg_read(DMA_CONTROL, value);
    check(value == '0, "CONTROL reads as zero");
    for (int r = 0; r < RINGS; r++) begin
      read_counters(r, written, full, staging, stopped, errs);
      check(written == 0 && full == 0 && staging == 0 && stopped == 0 && errs == 0, $sformatf(
            "ring %0d counters after CLEAR", r));
      reg_read(ring_reg(r, R_RECORD_NUMBER), value);
      check(int'(value) == expected_number[r], "CLEAR changed the record number");
    end
    reg_read(DMA_STRAY, value);
    check(value == '0, "STRAY_RESPONSES after CLEAR");
  endtask

  // The low word of WRITTEN is preloaded close to its carry, which the traffic
  // alone would take 2^32 records to reach.
  task automatic test_counter64();
    logic [31:0] low;
    logic [31:0] high;
    program_ring(0, 64'h0000_0090_0000_0000, 10, 16);
    latency_min = 30;
    u_dut.u_regs.written_lo_q[0] = 32'hFFFF_FFE0;
    fork
      host_loop();
      begin
        send(100, 4'h1, 1);
        host_stop = 1'b1;
      end
    join
    drain();
    reg_read(ring_reg(0, R_WRITTEN_HI), high);
    check(high == '0, "WRITTEN_HI before a WRITTEN_LO read");
    reg_read(ring_reg(0, R_WRITTEN_LO), low);
    reg_read(ring_reg(0, R_WRITTEN_HI), high);
    check({high, low} == 64'hFFFF_FFE0 + 64'd100, $sformatf("WRITTEN %h_%h", high, low));
    check(written_total[0] == 100, "counter test records written");
  endtask

  task automatic test_wrap();
    program_all(3, 4, 32);
    latency_min    = 60;
    latency_jitter = 60;
    fork
      host_loop();
      begin
        send(1500, 4'hF, -6);
        host_stop = 1'b1;
      end
    join
    drain();
    check_accounting(1'b0);
    for (int r = 0; r < RINGS; r++) begin
      check(expected_number[r] >= 8 * ring_size(r), $sformatf(
            "ring %0d wrapped fewer than 4 times", r));
    end
  endtask

  task automatic test_full();
    logic [31:0] value;
    program_ring(0, 64'h0000_0040_0000_0000, 4, 32);
    latency_min   = 30;
    host_pause[0] = 1'b1;
    send(100, 4'h1, 0);
    repeat (400) @(negedge clk);
    reg_read(ring_reg(0, R_WRITE_INDEX), value);
    check(value == 32'd16, $sformatf("full ring write index %0d", value));
    reg_read(ring_reg(0, R_DROP_FULL), value);
    check(value == 32'd84, $sformatf("full ring DROP_FULL %0d, expected 84", value));
    host_pause[0] = 1'b0;
    host_pass();
    for (int k = 0; k < 16; k++) begin
      check(consumed_ids[0][k] == k + 1, $sformatf(
            "full ring kept request %0d at %0d", consumed_ids[0][k], k));
    end
    repeat (10) @(negedge clk);
    fork
      host_loop();
      begin
        send(200, 4'h1, 16);
        host_stop = 1'b1;
      end
    join
    drain();
    reg_read(ring_reg(0, R_DROP_FULL), value);
    check(value == 32'd84, $sformatf("draining ring dropped, DROP_FULL %0d", value));
    check_accounting(1'b0);
  endtask

  task automatic test_staging();
    logic [31:0] value;
    program_ring(0, 64'h0000_0050_0000_0000, 12, 16);
    aw_hold = 1'b1;
    w_hold  = 1'b1;
    send(100, 4'h1, 1);
    repeat (50) @(negedge clk);
    reg_read(ring_reg(0, R_DROP_STAGING), value);
    check(value == 32'(100 - STAGE - READ_AHEAD_RECORDS), $sformatf(
          "DROP_STAGING %0d, expected %0d", value, 100 - STAGE - READ_AHEAD_RECORDS));
    reg_read(ring_reg(0, R_DROP_FULL), value);
    check(value == 32'd0, "staging test dropped for a full ring");
    aw_hold = 1'b0;
    w_hold  = 1'b0;
    drain();
    for (int k = 0; k < 64; k++) begin
      check(consumed_ids[0][k] == k + 1, "staging kept the wrong records");
    end

    // Staging full while slots are read out slowly and records keep coming
    aw_hold = 1'b1;
    w_hold  = 1'b1;
    send(80, 4'h1, 0);
    w_ready_pct = 30;
    fork
      host_loop();
      begin
        fork
          send(600, 4'h1, 0);
          begin
            repeat (20) @(negedge clk);
            aw_hold = 1'b0;
            w_hold  = 1'b0;
          end
        join
        host_stop = 1'b1;
      end
    join
    drain();
    reg_read(ring_reg(0, R_DROP_STAGING), value);
    check(value > 32'd100, $sformatf("slow drain DROP_STAGING %0d", value));
    check_accounting(1'b0);
  endtask

  task automatic test_flush();
    int start;
    program_ring(0, 64'h0000_0060_0000_0000, 6, 100);
    program_ring(1, 64'h0000_0061_0000_0000, 6, 0);
    latency_min = 40;

    // Three records leave by the timer as one short burst
    start = cycle;
    send(3, 4'h1, 0);
    repeat (200) @(negedge clk);
    check(bursts_issued[0] == 1, $sformatf("flush bursts %0d", bursts_issued[0]));
    check(last_aw_len[0] == 5, $sformatf("flush burst awlen %0d", last_aw_len[0]));
    check(last_aw_cycle[0] - start >= 100 && last_aw_cycle[0] - start <= 130, $sformatf(
          "flush burst after %0d cycles", last_aw_cycle[0] - start));

    // Five more complete the 256-byte block without waiting
    start = cycle;
    send(5, 4'h1, 0);
    repeat (40) @(negedge clk);
    check(bursts_issued[0] == 2, "second burst not issued at the boundary");
    check(last_aw_len[0] == 9, $sformatf("boundary burst awlen %0d", last_aw_len[0]));
    check(last_aw_cycle[0] - start < 40, "boundary burst waited for the timer");

    // Without a timer, records wait for a whole burst
    send(3, 4'h2, 0);
    repeat (1000) @(negedge clk);
    check(bursts_issued[1] == 0, "burst without flush timer or whole block");
    send(5, 4'h2, 0);
    repeat (40) @(negedge clk);
    check(bursts_issued[1] == 1 && last_aw_len[1] == 15, "whole burst not issued");
    drain();
    check_accounting(1'b1);
  endtask

  task automatic moderation_by_count(int ring, int count);
    int pulses_before;
    int events_before;
    pulses_before = irq_pulses;
    events_before = expected_events[ring];
    program_ring(ring, 64'h0000_0070_0000_0000 + (64'(ring) << 32), 8, 20, count, 0);
    host_stop = 1'b0;
    fork
      host_loop();
      begin
        send(300, 1 << ring, -12);
        host_stop = 1'b1;
      end
    join
    drain();
    repeat (20) @(negedge clk);
    check(irq_pulses - pulses_before == expected_events[ring] - events_before, $sformatf(
          "ring %0d: %0d irq pulses for %0d events",
          ring,
          irq_pulses - pulses_before,
          expected_events[ring] - events_before
          ));
    check(expected_events[ring] - events_before >= 300 / count / 2, "too few count events");
    $display("moderation ring %0d count %0d: %0d events", ring, count,
             expected_events[ring] - events_before);
  endtask

  task automatic test_moderation();
    logic [31:0] value;
    int first_b;
    int pulses_before;

    // Count moderation, with short bursts mixed in by the flush timer
    latency_min    = 20;
    latency_jitter = 30;
    moderation_by_count(0, 20);
    moderation_by_count(2, 7);
    reg_read(DMA_IRQ_STATUS, value);
    check(value == 32'h5, $sformatf("IRQ_STATUS %h", value));
    reg_write(DMA_IRQ_STATUS, 32'h1);
    reg_read(DMA_IRQ_STATUS, value);
    check(value == 32'h4, "IRQ_STATUS write 1 to clear");
    reg_write(DMA_IRQ_STATUS, 32'hFF);
    reg_read(DMA_IRQ_STATUS, value);
    check(value == '0, "IRQ_STATUS not cleared");

    // Timer moderation on ring 1
    host_stop = 1'b0;
    latency_jitter = 0;
    program_ring(1, 64'h0000_0071_0000_0000, 8, 10, 0, 300);
    pulses_before = irq_pulses;
    send(3, 4'h2, 0);
    repeat (100) @(negedge clk);
    check(responses[1] == 1, "timer moderation burst not answered");
    first_b = last_b_cycle[1];
    repeat (400) @(negedge clk);
    check(irq_pulses == pulses_before + 1, $sformatf(
          "timer moderation pulses %0d", irq_pulses - pulses_before));
    if (irq_pulses == pulses_before + 1) begin
      int delay;
      delay = irq_cycles[$] - first_b;
      check(delay >= 300 && delay <= 306, $sformatf("timer moderation after %0d cycles", delay));
      $display("moderation timer 300: interrupt %0d cycles after the write response", delay);
    end
    reg_read(DMA_IRQ_STATUS, value);
    check(value == 32'h2, $sformatf("IRQ_STATUS after timer %h", value));
    repeat (1000) @(negedge clk);
    check(irq_pulses == pulses_before + 1, "timer moderation repeated without records");
    host_pass();
    check_accounting(1'b1);
  endtask

  task automatic test_errors();
    logic [31:0] value;
    int written_before;
    int accepted;
    program_all(9, 9, 40);
    latency_min    = 100;
    latency_jitter = 50;
    error_ring     = 1;
    error_burst    = 3;
    error_resp     = SLVERR;
    fork
      host_loop();
      begin
        send(800, 4'hF, -4);
        host_stop = 1'b1;
      end
    join
    drain();
    reg_read(DMA_STATUS, value);
    check(value[7:4] == 4'b0010, $sformatf("STATUS.STOPPED %b", value[7:4]));
    reg_read(DMA_IRQ_STATUS, value);
    check(value[7:4] == 4'b0010, $sformatf("IRQ_STATUS.ERROR %b", value[7:4]));
    check(irq_pulses == 1, $sformatf("error irq pulses %0d", irq_pulses));
    reg_read(ring_reg(1, R_WRITE_INDEX), value);
    check(int'(value) == written_total[1], $sformatf(
          "stopped ring write index %0d, expected %0d", value, written_total[1]));
    check(bursts_issued[1] >= 3 && responses[1] >= 3, "ring 1 had fewer than three bursts");
    reg_read(ring_reg(1, R_ERRORS), value);
    check(value == 32'd1, $sformatf("ERRORS %0d", value));
    // Records accepted at or after the failed burst are neither written nor
    // dropped, so the accounting takes them from the record number.
    reg_read(ring_reg(1, R_RECORD_NUMBER), value);
    accepted = int'(value);
    check(accepted >= written_total[1] + failed_burst_records[1], "stopped ring record number");
    failed_burst_records[1] = accepted - written_total[1];
    check_accounting(1'b0);

    // A ring disabled with a burst outstanding refuses ENABLE and static
    // writes, and a late error response only counts
    latency_min = 2000;
    error_ring  = 2;
    error_burst = bursts_issued[2] + 1;
    error_resp  = DECERR;
    host_stop   = 1'b0;
    fork
      host_loop();
      send(8, 4'h4, 0);
    join_any
    repeat (60) @(negedge clk);
    host_stop = 1'b1;
    wait fork;
    reg_read(DMA_STATUS, value);
    check(value[10] == 1'b1, "ring 2 not busy");
    reg_write(ring_reg(2, R_CONTROL), 32'd0);
    ring_enabled[2] = 1'b0;
    reg_write(ring_reg(2, R_CONTROL), 32'd1, 1'b1);
    reg_write(ring_reg(2, R_SIZE), 32'd10, 1'b1);
    reg_write(ring_reg(2, R_BASE_LO), 32'h100, 1'b1);
    repeat (2100) @(negedge clk);
    reg_read(DMA_STATUS, value);
    check(value[10] == 1'b0, "ring 2 still busy");
    check(value[6] == 1'b0, "disabled ring stopped by an error");
    reg_read(ring_reg(2, R_ERRORS), value);
    check(value == 32'd1, "DECERR not counted on a disabled ring");
    reg_read(DMA_IRQ_STATUS, value);
    check(value[6] == 1'b0, "disabled ring raised an error interrupt");
    latency_min = 50;
    error_ring  = -1;

    // Register access rules
    reg_write(ring_reg(2, R_SIZE), 32'd2, 1'b1);
    reg_write(ring_reg(2, R_SIZE), 32'd21, 1'b1);
    reg_write(ring_reg(2, R_SIZE), 32'd20);
    reg_write(ring_reg(2, R_WRITE_INDEX), 32'd1, 1'b1);
    reg_write(DMA_STATUS, 32'd1, 1'b1);
    reg_read(BLOCK + 20'h8000, value, 1'b1);
    reg_read(BLOCK + 20'h0010, value, 1'b1);
    reg_read(BLOCK + 20'h0500, value, 1'b1);
    reg_read(ring_reg(0, 20'h28), value, 1'b1);
    reg_read(ring_reg(2, R_BASE_LO), value);
    check(value == 32'(ring_base[2]), "refused BASE_LO write changed the base");

    // Ring 1 starts again from record 0
    reg_write(ring_reg(1, R_CONTROL), 32'd0);
    ring_enabled[1] = 1'b0;
    repeat (10) @(negedge clk);
    reg_read(DMA_STATUS, value);
    check(value[9] == 1'b0, "ring 1 busy after its responses");
    written_before = written_total[1];
    program_ring(1, 64'h0000_0081_0000_0000, 9, 40);
    consumed_ids[1].delete();
    host_stop = 1'b0;
    fork
      host_loop();
      begin
        send(100, 4'h2, 2);
        host_stop = 1'b1;
      end
    join
    drain();
    reg_read(DMA_STATUS, value);
    check(value[7:4] == 4'b0000, "ring 1 still stopped after enable");
    check(written_total[1] - written_before == 100, "re-enabled ring lost records");
    check(expected_number[1] == 100, "re-enabled ring numbers");
  endtask

  task automatic test_reset();
    logic [31:0] value;
    int stale_before;
    int waited;
    program_all(8, 10, 32);
    latency_min    = 300;
    latency_jitter = 100;
    aw_ready_pct   = 80;
    w_ready_pct    = 80;
    fork
      host_loop();
      send(600, 4'hF, 1);
    join_none
    repeat (400) @(negedge clk);

    // Reset while a burst is between its first and last beat
    waited = 0;
    while (!(wvalid && !wlast && data_queue.size() != 0 && data_queue[0].beats != 0) &&
           waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 5000, "no burst in progress for the reset");
    disable fork;
    dma_valid = 1'b0;
    reg_req   = '0;
    apply_reset(4);

    // Access in the first cycle after reset
    reg_read(DMA_STATUS, value);
    check(value == '0, $sformatf("STATUS after reset %h", value));
    for (int r = 0; r < RINGS; r++) begin
      reg_read(ring_reg(r, R_WRITE_INDEX), value);
      check(value == '0, "write index after reset");
      reg_read(ring_reg(r, R_CONTROL), value);
      check(value == '0, "ring enabled after reset");
      ring_enabled[r] = 1'b0;
    end

    // Responses owed from before the reset are ignored
    stale_before = stale_responses;
    for (int r = 0; r < RINGS; r++) stale_before += response_queue[r].size();
    check(stale_before != 0, "no responses owed at the reset");
    repeat (latency_min + latency_jitter + 200) @(negedge clk);
    check(stale_responses == stale_before, $sformatf(
          "stale responses %0d of %0d", stale_responses, stale_before));
    reg_read(DMA_STRAY, value);
    check(int'(value) == stale_before, $sformatf(
          "STRAY_RESPONSES %0d, expected %0d", value, stale_before));
    reg_read(DMA_STATUS, value);
    check(value == '0, "STATUS after stray responses");
    $display("reset: %0d responses from before the reset ignored", stale_before);

    // The host programs the rings again
    restart_traffic(500);
  endtask

  // OKAY responses that arrive after ENABLE is cleared (ring 0) or after an
  // error stop (ring 1) count neither in WRITTEN nor towards IRQ_COUNT.
  task automatic test_late_okay();
    logic [31:0] value;
    int          pulses_before;
    latency_min    = 600;
    latency_jitter = 0;
    error_ring     = 1;
    error_burst    = 1;
    error_resp     = SLVERR;
    program_ring(0, 64'h0000_0090_0000_0000, 5, 0, 8, 0);
    program_ring(1, 64'h0000_0091_0000_0000, 5, 0, 8, 0);
    send(16, 4'h1, 1);
    send(16, 4'h2, 1);
    repeat (60) @(negedge clk);
    check(bursts_issued[0] == 2 && bursts_issued[1] == 2, "late_okay: bursts not issued");
    check(responses[0] == 0 && responses[1] == 0, "late_okay: responses before the disable");
    reg_write(ring_reg(0, R_CONTROL), 32'd0);
    ring_enabled[0] = 1'b0;
    pulses_before   = irq_pulses;
    repeat (latency_min + 200) @(negedge clk);
    check(responses[0] == 2 && responses[1] == 2, "late_okay: responses missing");
    reg_read(DMA_STATUS, value);
    check(value[11:8] == 4'b0000, $sformatf("late_okay: BUSY %b", value[11:8]));
    check(value[7:4] == 4'b0010, $sformatf("late_okay: STOPPED %b", value[7:4]));
    for (int r = 0; r < 2; r++) begin
      reg_read(ring_reg(r, R_WRITTEN_LO), value);
      check(value == '0, $sformatf("late_okay: ring %0d WRITTEN %0d", r, value));
      reg_read(ring_reg(r, R_WRITE_INDEX), value);
      check(value == '0, $sformatf("late_okay: ring %0d WRITE_INDEX %0d", r, value));
    end
    reg_read(ring_reg(1, R_ERRORS), value);
    check(value == 32'd1, $sformatf("late_okay: ring 1 ERRORS %0d", value));
    reg_read(DMA_IRQ_STATUS, value);
    check(value == 32'h20, $sformatf("late_okay: IRQ_STATUS %h", value));
    check(irq_pulses - pulses_before == 1, $sformatf(
          "late_okay: %0d interrupt pulses, expected the error only", irq_pulses - pulses_before));
    $display("late_okay: 2 OKAY responses after the disable and 1 after the stop, none counted");
    error_ring = -1;
  endtask

  // Edge-exact stimulus. Edge n is the rising edge after which cycle reads n,
  // and the inputs set at the falling edge before it are taken at it.
  task automatic wait_before_edge(int clock_edge);
    check(cycle < clock_edge, $sformatf("edge %0d already passed at cycle %0d", clock_edge, cycle));
    while (cycle < clock_edge - 1) @(negedge clk);
  endtask

  task automatic write_at(int clock_edge, logic [19:0] address, logic [31:0] data);
    wait_before_edge(clock_edge);
    reg_req.valid = 1'b1;
    reg_req.write = 1'b1;
    reg_req.addr  = address;
    reg_req.wdata = data;
    @(negedge clk);
    check(reg_rsp.ready && !reg_rsp.error && cycle == clock_edge, $sformatf(
          "write %h not taken at edge %0d", address, clock_edge));
    reg_req.valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic send_at(int clock_edge, int ring);
    wait_before_edge(clock_edge);
    send(1, 1 << ring, 0);
  endtask

  // Ring 1 writes one burst, and its response is presented when due. The
  // handshake edge is returned once the burst's last beat is accepted. The
  // model raises bvalid and takes the response at the same falling edge, so
  // the handshake is at the rising edge after the cycle it records.
  task automatic burst_for_response(output int handshake_edge);
    program_ring(1, 64'h0000_00A0_0000_0000, 4, 0);
    send(BURST_RECORDS, 4'h2, 0);
    while (response_queue[1].size() == 0) @(negedge clk);
    handshake_edge = response_queue[1][0].due + 1;
  endtask

  // A counter event at edge count_edge, with CLEAR written at count_edge + d,
  // is kept only when it comes after the clear.
  task automatic test_clear_edge();
    logic [31:0] value;
    int          request_edge;
    int          handshake_edge;
    int          count_edge;
    int          clear_edge;
    int          expected;
    int          responses_before;
    latency_min    = 100;
    latency_jitter = 0;

    // Drops of the disabled ring 0
    for (int d = -2; d <= 2; d++) begin
      reg_write(DMA_CONTROL, 32'h1);
      request_edge = cycle + 20;
      count_edge   = request_edge + DROP_COUNT_EDGES;
      clear_edge   = count_edge + d;
      fork
        send_at(request_edge, 0);
        write_at(clear_edge, DMA_CONTROL, 32'h1);
      join
      repeat (10) @(negedge clk);
      expected = (count_edge > clear_edge) ? 1 : 0;
      reg_read(ring_reg(0, R_DROP_STOPPED), value);
      check(int'(value) == expected, $sformatf(
            "clear_edge: drop %0d edges from CLEAR, DROP_STOPPED %0d, expected %0d",
            count_edge - clear_edge, value, expected));
    end

    // OKAY and SLVERR responses of ring 1, counted in WRITTEN and ERRORS
    for (int error = 0; error < 2; error++) begin
      for (int d = -2; d <= 2; d++) begin
        error_ring  = error ? 1 : -1;
        error_burst = bursts_issued[1] + 1;
        error_resp  = SLVERR;
        reg_write(DMA_CONTROL, 32'h1);
        responses_before = responses[1];
        burst_for_response(handshake_edge);
        count_edge = handshake_edge + RESPONSE_COUNT_EDGES;
        clear_edge = count_edge + d;
        write_at(clear_edge, DMA_CONTROL, 32'h1);
        while (responses[1] == responses_before) @(negedge clk);
        check(last_b_cycle[1] + 1 == handshake_edge, $sformatf(
              "clear_edge: response at edge %0d, planned %0d", last_b_cycle[1] + 1, handshake_edge));
        count_edge = last_b_cycle[1] + 1 + RESPONSE_COUNT_EDGES;
        repeat (10) @(negedge clk);
        if (error) begin
          expected = (count_edge > clear_edge) ? 1 : 0;
          reg_read(ring_reg(1, R_ERRORS), value);
          check(int'(value) == expected, $sformatf(
                "clear_edge: error response %0d edges from CLEAR, ERRORS %0d, expected %0d",
                count_edge - clear_edge, value, expected));
        end else begin
          expected = (count_edge > clear_edge) ? BURST_RECORDS : 0;
          reg_read(ring_reg(1, R_WRITTEN_LO), value);
          check(int'(value) == expected, $sformatf(
                "clear_edge: OKAY response %0d edges from CLEAR, WRITTEN %0d, expected %0d",
                count_edge - clear_edge, value, expected));
        end
        reg_write(ring_reg(1, R_CONTROL), 32'd0);
        ring_enabled[1] = 1'b0;
      end
    end
    error_ring = -1;

    // Stray responses on the idle ring 2
    stray_ring = 2;
    for (int d = -2; d <= 2; d++) begin
      reg_write(DMA_CONTROL, 32'h1);
      stray_at       = cycle + 20;
      handshake_edge = stray_at + 1;
      count_edge     = handshake_edge + RESPONSE_COUNT_EDGES;
      clear_edge     = count_edge + d;
      write_at(clear_edge, DMA_CONTROL, 32'h1);
      repeat (10) @(negedge clk);
      check(last_stray_cycle + 1 == handshake_edge, $sformatf(
            "clear_edge: stray response at edge %0d, planned %0d", last_stray_cycle + 1,
            handshake_edge));
      expected = (count_edge > clear_edge) ? 1 : 0;
      reg_read(DMA_STRAY, value);
      check(int'(value) == expected, $sformatf(
            "clear_edge: stray response %0d edges from CLEAR, STRAY_RESPONSES %0d, expected %0d",
            count_edge - clear_edge, value, expected));
    end
    stray_at = -1;
    $display("clear_edge: drops, OKAY, SLVERR and stray responses swept across CLEAR");
  endtask

  // A record reaching the ring check d edges after the write that sets or
  // clears ENABLE. Setting takes records from d = 2, clearing drops from d = 1.
  task automatic test_enable_edge();
    logic [31:0] value;
    int          write_edge;
    int          dropped_before;
    int          taken;
    program_ring(0, 64'h0000_00B0_0000_0000, 4, 0);
    reg_write(ring_reg(0, R_CONTROL), 32'd0);
    ring_enabled[0] = 1'b0;

    for (int set = 1; set >= 0; set--) begin
      for (int d = -1; d <= 3; d++) begin
        if (!set) reg_write(ring_reg(0, R_CONTROL), 32'd1);
        reg_read(ring_reg(0, R_DROP_STOPPED), value);
        dropped_before = int'(value);
        write_edge     = cycle + 20;
        fork
          send_at(write_edge + d - RING_CHECK_EDGES, 0);
          write_at(write_edge, ring_reg(0, R_CONTROL), 32'(set));
        join
        repeat (10) @(negedge clk);
        taken = set ? int'(d >= 2) : int'(d <= 0);
        reg_read(ring_reg(0, R_RECORD_NUMBER), value);
        check(int'(value) == taken, $sformatf(
              "enable_edge: ENABLE %0d, record %0d edges after, RECORD_NUMBER %0d, expected %0d",
              set, d, value, taken));
        reg_read(ring_reg(0, R_DROP_STOPPED), value);
        check(int'(value) == dropped_before + 1 - taken, $sformatf(
              "enable_edge: ENABLE %0d, record %0d edges after, DROP_STOPPED %0d, expected %0d",
              set, d, value, dropped_before + 1 - taken));
        if (set) reg_write(ring_reg(0, R_CONTROL), 32'd0);
        reg_read(DMA_STATUS, value);
        check(value[8] == 1'b0, "enable_edge: ring 0 busy with no burst taken");
      end
    end
    $display("enable_edge: records swept across setting and clearing ENABLE");
  endtask

  // A register read is presented as the reset falls and held through it. The
  // block must not answer while in reset, and must answer within REG_TIMEOUT
  // cycles after the reset ends.
  task automatic test_reset_access();
    logic [31:0] value;
    int          hold;
    int          waited;
    int          stale_before;
    program_all(8, 10, 32);
    latency_min    = 200;
    latency_jitter = 200;
    aw_ready_pct   = 70;
    w_ready_pct    = 30;
    fork
      host_loop();
      send(400, 4'hF, 0);
    join_none
    repeat (300 + $urandom_range(0, 200)) @(negedge clk);
    disable fork;
    dma_valid = 1'b0;
    reg_req   = '0;
    @(negedge clk);

    // Read of ring 1 WRITE_INDEX held across the reset
    hold = $urandom_range(1, 40);
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr = ring_reg(1, R_WRITE_INDEX);
    reg_req.wdata = '0;
    #0.2 rst_n = 1'b0;
    repeat (hold) begin
      @(negedge clk);
      check(!reg_rsp.ready, "register response while in reset");
    end
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(negedge clk);
    check(!reg_rsp.ready, "register response before a clock edge out of reset");
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!reg_rsp.ready && waited < REG_TIMEOUT);
    check(reg_rsp.ready, "no register response after the reset");
    check(!reg_rsp.error && reg_rsp.rdata == '0, $sformatf(
          "WRITE_INDEX after the reset: error %0d value %h", reg_rsp.error, reg_rsp.rdata));
    reg_req = '0;
    @(negedge clk);
    for (int r = 0; r < RINGS; r++) ring_enabled[r] = 1'b0;

    // Every ring back at reset values
    reg_read(DMA_STATUS, value);
    check(value == '0, $sformatf("STATUS after the reset %h", value));
    for (int r = 0; r < RINGS; r++) begin
      reg_read(ring_reg(r, R_SIZE), value);
      check(value == 32'd3, $sformatf("ring %0d RING_SIZE %0d after the reset", r, value));
      reg_read(ring_reg(r, R_CONTROL), value);
      check(value == '0, $sformatf("ring %0d enabled after the reset", r));
      reg_read(ring_reg(r, R_RECORD_NUMBER), value);
      check(value == '0, $sformatf("ring %0d RECORD_NUMBER %0d after the reset", r, value));
    end

    // Owed responses drain as strays, then the rings run again
    stale_before = stale_responses;
    for (int r = 0; r < RINGS; r++) stale_before += response_queue[r].size();
    repeat (latency_min + latency_jitter + 200) @(negedge clk);
    reg_read(DMA_STRAY, value);
    check(int'(value) == stale_before, $sformatf(
          "STRAY_RESPONSES %0d, expected %0d", value, stale_before));
    $display("reset_access: %0d cycles in reset, answer %0d cycles after, %0d stray responses",
             hold, waited, stale_before);

    restart_traffic(300);
  endtask

  // Fresh rings and full-speed memory after a reset, then checked traffic
  task automatic restart_traffic(int records);
    memory.delete();
    for (int r = 0; r < RINGS; r++) begin
      sent[r] = 0;
      consumed_ids[r].delete();
      written_total[r] = 0;
    end
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    latency_min  = 100;
    host_stop    = 1'b0;
    program_all(10, 10, 32);
    fork
      host_loop();
      begin
        send(records, 4'hF, 2);
        host_stop = 1'b1;
      end
    join
    drain();
    check_accounting(1'b1);
  endtask

  // +ring_log2 sets the ring size, so a run can hold the documented minimum
  task automatic test_peak(int ring_mask, int latency);
    int start;
    int log2_size;
    if (!$value$plusargs("ring_log2=%d", log2_size)) log2_size = 12;
    for (int r = 0; r < RINGS; r++) begin
      if (ring_mask[r]) program_ring(r, 64'h0000_0100_0000_0000 + (64'(r) << 32), log2_size, 512);
    end
    latency_min    = latency;
    latency_jitter = 0;
    start          = cycle;
    fork
      host_loop();
      begin
        send(20000, ring_mask, 1);
        host_stop = 1'b1;
      end
    join
    drain(40000);
    $display("peak: %0d records in %0d cycles, write response %0d cycles after the last beat",
             20000, cycle - start, latency);
    $display("peak: ring size %0d records", 1 << log2_size);
    $display("peak: %0d bursts outstanding at most", max_outstanding);
    check_accounting(latency <= 480);
    $display("peak: %0d records written, %0d dropped", total_written, total_dropped);
  endtask

  // Wait until ring has had count responses since the test began
  task automatic wait_responses(int ring, int count, int limit = 5000);
    int start;
    start = cycle;
    while (responses[ring] < count && cycle - start < limit) @(negedge clk);
    check(responses[ring] >= count, $sformatf(
          "ring %0d: %0d responses, waited for %0d", ring, responses[ring], count));
  endtask

  // Interrupt pulses since pulses_before against the event cycles expected,
  // each pulse at most 6 cycles after its event
  task automatic check_pulses(string name, int pulses_before, int expected[$]);
    check(irq_pulses - pulses_before == expected.size(), $sformatf(
          "%s: %0d interrupt pulses, expected %0d", name, irq_pulses - pulses_before,
          expected.size()));
    if (irq_pulses - pulses_before != expected.size()) return;
    foreach (expected[k]) begin
      int delay;
      delay = irq_cycles[pulses_before+k] - expected[k];
      check(delay >= 0 && delay <= 6, $sformatf(
            "%s: pulse %0d at cycle %0d, event due at cycle %0d", name, k,
            irq_cycles[pulses_before+k], expected[k]));
    end
  endtask

  // The timer of a ring disabled with records counted still raises its
  // event, and setting ENABLE clears the count and raises none.
  task automatic test_moderation_disable();
    localparam int TIMEOUT = 300;
    logic [31:0] value;
    int          first_b;
    int          second_b;
    int          pulses_before;
    int          expected[$];
    latency_min    = 40;
    latency_jitter = 0;

    // Timer running across the disable
    program_ring(0, 64'h0000_00C0_0000_0000, 6, 10, 0, TIMEOUT);
    pulses_before = irq_pulses;
    send(3, 4'h1, 0);
    wait_responses(0, responses[0] + 1);
    first_b = last_b_cycle[0];
    host_pass();
    reg_write(ring_reg(0, R_CONTROL), 32'd0);
    ring_enabled[0] = 1'b0;
    reg_read(DMA_STATUS, value);
    check(value[8] == 1'b0, "moderation_disable: ring 0 busy after its response");
    while (cycle < first_b + TIMEOUT + 20) @(negedge clk);
    expected.push_back(first_b + TIMEOUT);
    check_pulses("moderation_disable: timer of a disabled ring", pulses_before, expected);
    reg_read(DMA_IRQ_STATUS, value);
    check(value == 32'h1, $sformatf("moderation_disable: IRQ_STATUS %h after the timer", value));
    reg_write(DMA_IRQ_STATUS, 32'hFF);

    // Setting ENABLE again
    pulses_before = irq_pulses;
    program_ring(0, 64'h0000_00C0_0000_0000, 6, 10, 0, TIMEOUT);
    repeat (2 * TIMEOUT) @(negedge clk);
    expected.delete();
    check_pulses("moderation_disable: ENABLE set again", pulses_before, expected);
    reg_read(DMA_IRQ_STATUS, value);
    check(value == '0, $sformatf("moderation_disable: IRQ_STATUS %h after ENABLE", value));

    // A count of 8 left by the disable is cleared, so 8 more records after
    // ENABLE raise no count event and start the timer afresh
    reg_write(ring_reg(0, R_CONTROL), 32'd0);
    program_ring(0, 64'h0000_00C0_0000_0000, 6, 0, 2 * BURST_RECORDS, TIMEOUT);
    pulses_before = irq_pulses;
    send(BURST_RECORDS, 4'h1, 0);
    wait_responses(0, responses[0] + 1);
    first_b = last_b_cycle[0];
    host_pass();
    reg_write(ring_reg(0, R_CONTROL), 32'd0);
    ring_enabled[0] = 1'b0;
    program_ring(0, 64'h0000_00C0_0000_0000, 6, 0, 2 * BURST_RECORDS, TIMEOUT);
    send(BURST_RECORDS, 4'h1, 0);
    wait_responses(0, responses[0] + 1);
    second_b = last_b_cycle[0];
    check(second_b < first_b + TIMEOUT, "moderation_disable: ring enabled again too late");
    while (cycle < second_b + TIMEOUT + 20) @(negedge clk);
    expected.push_back(second_b + TIMEOUT);
    check_pulses("moderation_disable: count after ENABLE", pulses_before, expected);
    host_pass();
    $display("moderation_disable: timer kept while disabled, count and timer cleared by ENABLE");
  endtask

  // Two bursts fill IRQ_COUNT, the second answered d cycles after the first,
  // around the cycle in which IRQ_TIMEOUT passes. Up to d = IRQ_TIMEOUT one
  // event covers both. Beyond it the timer fires first, and the second burst
  // starts a count of its own.
  task automatic test_moderation_meet();
    localparam int TIMEOUT = 200;
    logic [31:0] value;
    latency_min    = 3000;
    latency_jitter = 0;
    program_ring(0, 64'h0000_00C8_0000_0000, 8, 0, 2 * BURST_RECORDS, TIMEOUT);
    for (int d = TIMEOUT - 2; d <= TIMEOUT + 2; d++) begin
      int pulses_before;
      int responses_before;
      int first_b;
      int second_b;
      int waited;
      int expected[$];
      pulses_before    = irq_pulses;
      responses_before = responses[0];
      send(2 * BURST_RECORDS, 4'h1, 0);
      waited = 0;
      while (response_queue[0].size() < 2 && waited < 1000) begin
        @(negedge clk);
        waited++;
      end
      check(response_queue[0].size() == 2, "moderation_meet: bursts not written");
      response_queue[0][0].due = cycle + 10;
      response_queue[0][1].due = cycle + 10 + d;
      wait_responses(0, responses_before + 1);
      first_b = last_b_cycle[0];
      wait_responses(0, responses_before + 2);
      second_b = last_b_cycle[0];
      check(second_b - first_b == d, $sformatf(
            "moderation_meet: responses %0d cycles apart, planned %0d", second_b - first_b, d));
      expected.delete();
      if (d <= TIMEOUT) begin
        expected.push_back(second_b);
      end else begin
        expected.push_back(first_b + TIMEOUT);
        expected.push_back(second_b + TIMEOUT);
      end
      while (cycle < second_b + TIMEOUT + 20) @(negedge clk);
      check_pulses($sformatf("moderation_meet: second response %0d cycles after the first", d),
                   pulses_before, expected);
      reg_read(DMA_IRQ_STATUS, value);
      check(value == 32'h1, $sformatf("moderation_meet: IRQ_STATUS %h", value));
      reg_write(DMA_IRQ_STATUS, 32'hFF);
      host_pass();
    end
    $display("moderation_meet: count and timer swept across one cycle");
  endtask

  // Counters preloaded one below their maximum stop there after three more
  // events each, which the traffic alone would take 2^32 events to reach.
  task automatic test_saturation();
    localparam logic [31:0] NEAR_MAX = 32'hFFFF_FFFE;
    localparam int COUNTERS = 4;
    logic [19:0] offsets[COUNTERS] = '{R_DROP_FULL, R_DROP_STAGING, R_DROP_STOPPED, R_ERRORS};
    int          target[RINGS] = '{2, 0, 1, 3};  // counter driven on each ring
    logic [31:0] value;
    latency_min    = 100;
    latency_jitter = 0;
    program_ring(1, 64'h0000_00D1_0000_0000, 3, 10);
    program_ring(2, 64'h0000_00D2_0000_0000, 12, 10);
    program_ring(3, 64'h0000_00D3_0000_0000, 12, 10);
    for (int r = 0; r < RINGS; r++) begin
      for (int c = 0; c < COUNTERS; c++) u_dut.u_regs.counter_q[r][c] = NEAR_MAX;
    end
    u_dut.u_regs.stray_q = NEAR_MAX;

    // DROP_STOPPED on the disabled ring 0, and three stray responses
    send(3, 4'h1, 0);
    stray_ring = 0;
    repeat (3) begin
      stray_at = cycle + 4;
      repeat (8) @(negedge clk);
    end
    stray_at = -1;

    // DROP_FULL on ring 1 of 8 records, never read
    send(BURST_RECORDS + 3, 4'h2, 0);
    wait_responses(1, responses[1] + 1);

    // ERRORS on ring 3, every burst answered SLVERR
    error_ring  = 3;
    error_every = 1'b1;
    error_resp  = SLVERR;
    send(3 * BURST_RECORDS, 4'h8, 0);
    wait_responses(3, responses[3] + 3);
    error_ring  = -1;
    error_every = 1'b0;

    // DROP_STAGING on ring 2 while both write channels are held
    aw_hold = 1'b1;
    w_hold  = 1'b1;
    send(STAGE + READ_AHEAD_RECORDS + 3, 4'h4, 0);
    repeat (20) @(negedge clk);
    aw_hold = 1'b0;
    w_hold  = 1'b0;
    repeat (300) @(negedge clk);

    for (int r = 0; r < RINGS; r++) begin
      for (int c = 0; c < COUNTERS; c++) begin
        logic [31:0] expected;
        expected = (c == target[r]) ? 32'hFFFF_FFFF : NEAR_MAX;
        reg_read(ring_reg(r, offsets[c]), value);
        check(value == expected, $sformatf(
              "saturation: ring %0d counter at %h reads %h, expected %h", r, offsets[c], value,
              expected));
      end
    end
    reg_read(DMA_STRAY, value);
    check(value == 32'hFFFF_FFFF, $sformatf("saturation: STRAY_RESPONSES %h", value));

    // CLEAR takes saturated counters to zero
    reg_write(DMA_CONTROL, 32'h1);
    for (int r = 0; r < RINGS; r++) begin
      for (int c = 0; c < COUNTERS; c++) begin
        reg_read(ring_reg(r, offsets[c]), value);
        check(value == '0, $sformatf("saturation: ring %0d counter at %h after CLEAR %h", r,
                                     offsets[c], value));
      end
    end
    reg_read(DMA_STRAY, value);
    check(value == '0, "saturation: STRAY_RESPONSES after CLEAR");
    $display("saturation: four ring counters and STRAY_RESPONSES held at their maximum");
  endtask

  // EXOKAY is not an error response, so its bursts are written
  task automatic test_exokay();
    logic [31:0] value;
    program_ring(0, 64'h0000_00E0_0000_0000, 6, 10);
    latency_min    = 50;
    latency_jitter = 20;
    error_ring     = 0;
    error_every    = 1'b1;
    error_resp     = 2'b01;
    fork
      host_loop();
      begin
        send(40, 4'h1, 1);
        host_stop = 1'b1;
      end
    join
    drain();
    error_ring  = -1;
    error_every = 1'b0;
    reg_read(DMA_STATUS, value);
    check(value[7:4] == '0, $sformatf("exokay: STATUS.STOPPED %b", value[7:4]));
    reg_read(DMA_IRQ_STATUS, value);
    check(value == '0, $sformatf("exokay: IRQ_STATUS %h", value));
    reg_read(ring_reg(0, R_ERRORS), value);
    check(value == '0, $sformatf("exokay: ERRORS %0d", value));
    check(irq_pulses == 0, "exokay: interrupt without an event");
    check_accounting(1'b1);
  endtask

  // The host writes its read index with random bits above 2S - 1, and every
  // ring wraps its indexes at least once
  task automatic test_read_index_high();
    host_index_high = 1'b1;
    latency_min     = 50;
    latency_jitter  = 100;
    test_traffic(3000, -4, 7, 8, 1'b1);
    for (int r = 0; r < RINGS; r++) begin
      check(expected_number[r] > 2 * ring_size(r), $sformatf(
            "read_index_high: ring %0d took %0d records, fewer than 2S", r, expected_number[r]));
    end
  endtask

  // Traffic on every ring through 2,000 cycles of awready low and then
  // 2,000 cycles of wready low. Records that find their staging full are
  // dropped and counted, and the rest are written in order once the channel
  // opens. Rings of 1,024 records that the host keeps read never fill.
  task automatic test_channel_hold();
    logic [31:0] value;
    program_all(10, 10, 32);
    latency_min    = 100;
    latency_jitter = 100;
    fork
      host_loop();
      begin
        send(4000, 4'hF, 1);
        host_stop = 1'b1;
      end
      begin
        repeat (500) @(negedge clk);
        aw_hold = 1'b1;
        repeat (2000) @(negedge clk);
        aw_hold = 1'b0;
        repeat (500) @(negedge clk);
        w_hold = 1'b1;
        repeat (2000) @(negedge clk);
        w_hold = 1'b0;
      end
    join
    drain();
    for (int r = 0; r < RINGS; r++) begin
      reg_read(ring_reg(r, R_DROP_FULL), value);
      check(value == '0, $sformatf("channel_hold: ring %0d DROP_FULL %0d", r, value));
      reg_read(ring_reg(r, R_DROP_STAGING), value);
      check(value != '0, $sformatf("channel_hold: ring %0d dropped nothing for staging", r));
    end
    check_accounting(1'b0);
    $display("channel_hold: %0d bursts outstanding at most", max_outstanding);
  endtask

  // The slave holds awready low until it has seen wvalid of the next burst
  // (aw_wait 1) or has taken every beat of it (aw_wait 2). A master that waits
  // for awready before it asserts wvalid stalls for good, and the watchdog
  // ends the run.
  task automatic test_data_first();
    int bursts;
    if (!$value$plusargs("aw_wait=%d", aw_wait)) aw_wait = 2;
    aw_ready_pct   = $urandom_range(50, 100);
    w_ready_pct    = $urandom_range(70, 100);
    latency_min    = 50;
    latency_jitter = 200;
    $display("data_first: aw_wait %0d awready %0d%% wready %0d%%", aw_wait, aw_ready_pct,
             w_ready_pct);
    program_all(8, 10, 64);
    last_handshake_cycle = cycle;
    stall_limit = 2000;
    fork
      host_loop();
      begin
        send(3000, 4'hF, -6);
        host_stop = 1'b1;
      end
    join
    drain();
    check_accounting(1'b1);
    check(early_beats.size() == 0, "data_first: beats left without an address");
    bursts = 0;
    for (int r = 0; r < RINGS; r++) bursts += bursts_issued[r];
    if (aw_wait == 2) begin
      check(early_burst_total == bursts, $sformatf(
            "data_first: %0d of %0d bursts had their data first", early_burst_total, bursts));
    end else begin
      check(early_burst_total != 0, "data_first: no burst had its data first");
    end
    $display("data_first: %0d of %0d bursts addressed after data, %0d early beats, at most %0d bursts ahead",
             early_burst_total, bursts, early_beat_total, early_burst_peak);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    for (int r = 0; r < RINGS; r++) begin
      bursts_issued[r] = 0;
      responses[r] = 0;
      written_total[r] = 0;
      expected_events[r] = 0;
      irq_count_set[r] = 0;
      ring_stopped[r] = 1'b0;
    end
    start_up();
    case (test_name)
      "basic": begin
        latency_min    = 50;
        latency_jitter = 100;
        test_traffic(3000, -4, 8, 10, 1'b1);
        test_clear();
      end
      "random": begin
        aw_ready_pct   = $urandom_range(30, 100);
        w_ready_pct    = $urandom_range(50, 100);
        latency_min    = $urandom_range(10, 500);
        latency_jitter = $urandom_range(0, 300);
        host_delay     = $urandom_range(0, 20);
        $display("random: awready %0d%% wready %0d%% latency %0d+%0d host delay %0d", aw_ready_pct,
                 w_ready_pct, latency_min, latency_jitter, host_delay);
        test_traffic(4000, -8, 3, 20, 1'b0);
      end
      "wrap":         test_wrap();
      "counter64":    test_counter64();
      "full":         test_full();
      "staging":      test_staging();
      "flush":        test_flush();
      "moderation":   test_moderation();
      "errors":       test_errors();
      "reset":        test_reset();
      "reset_access": test_reset_access();
      "peak":         test_peak(4'h1, 480);
      "peak4":        test_peak(4'hF, 480);
      "peak_slow":    test_peak(4'h1, 700);
      "late_okay":    test_late_okay();
      "clear_edge":   test_clear_edge();
      "enable_edge":  test_enable_edge();
      "moderation_disable": test_moderation_disable();
      "moderation_meet": test_moderation_meet();
      "saturation":   test_saturation();
      "exokay":       test_exokay();
      "channel_hold": test_channel_hold();
      "data_first":   test_data_first();
      "read_index_high": test_read_index_high();
      default:        check(0, {"unknown test ", test_name});
    endcase
    repeat (10) @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
