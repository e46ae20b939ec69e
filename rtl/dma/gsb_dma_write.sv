// ============================================================================
// gsb_dma_write.sv : burst choice, staging RAM and AXI4 write master
// ============================================================================

module gsb_dma_write
  import gsb_pkg::*;
  import gsb_dma_pkg::*;
#(
    parameter  int unsigned NUM_RINGS     = 4,
    parameter  int unsigned STAGE_RECORDS = 64,
    parameter  int unsigned MAX_BURSTS    = 32,
    localparam int unsigned STAGE_W       = $clog2(STAGE_RECORDS),
    localparam int unsigned RING_SEL_W    = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1,
    localparam int unsigned STAGE_AW      = RING_SEL_W + STAGE_W,
    localparam int unsigned OUTSTAND_W    = $clog2(MAX_BURSTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Burst requests of the rings
    input  logic [      NUM_RINGS-1:0] burst_request,
    input  logic [BURST_RECORDS_W-1:0] burst_records [NUM_RINGS],
    input  logic [        INDEX_W-1:0] burst_first   [NUM_RINGS],
    input  logic [     AXI_ADDR_W-1:0] ring_base     [NUM_RINGS],
    input  logic [    LOG2_SIZE_W-1:0] ring_log2_size[NUM_RINGS],
    output logic [      NUM_RINGS-1:0] burst_grant,
    output logic [      NUM_RINGS-1:0] record_freed,

    // Staging write port
    input logic                stage_wen,
    input logic [STAGE_AW-1:0] stage_waddr,
    input logic [RECORD_W-1:0] stage_wdata,

    // Write responses, routed to the rings
    input  logic [ NUM_RINGS-1:0] ring_busy,
    output logic [ NUM_RINGS-1:0] response_valid,
    output logic                  response_error,
    output logic [OUTSTAND_W-1:0] outstanding,

    // AXI4 write channels
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp
);

  localparam int unsigned ADD_STAGES = 3;
  localparam int unsigned AW_DEPTH = 8;
  localparam int unsigned AW_CW = $clog2(AW_DEPTH + 1);
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_CW = $clog2(WQ_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BEAT_W = $clog2(BURST_RECORDS * BEATS_PER_RECORD);

  typedef struct packed {
    logic [RING_SEL_W-1:0]      ring;
    logic [STAGE_W-1:0]         slot;
    logic [BURST_RECORDS_W-1:0] records;
  } burst_t;

  typedef struct packed {
    burst_t                burst;
    logic [AXI_ADDR_W-1:0] addr;
  } address_t;

  typedef struct packed {
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  // Choice
  logic                      grant_valid;
  logic     [ NUM_RINGS-1:0] grant_onehot;
  logic     [RING_SEL_W-1:0] grant_index;
  logic                      choose;
  logic     [OUTSTAND_W-1:0] outstanding_q;
  logic     [     AW_CW-1:0] aw_credit_q;
  logic     [     WQ_CW-1:0] wq_credit_q;
  logic                      response_taken;

  // Address pipeline
  logic                      chosen_valid_q;
  burst_t                    chosen_q;
  logic     [AXI_ADDR_W-1:0] chosen_base_q;
  logic     [AXI_ADDR_W-1:0] chosen_offset_q;
  logic     [   INDEX_W-1:0] offset_index;
  logic     [AXI_ADDR_W-1:0] burst_addr;
  logic     [ADD_STAGES-1:0] add_valid_q;
  burst_t                    add_burst_q     [      ADD_STAGES];

  // Address channel
  address_t                  aw_push_data;
  address_t                  aw_head;
  logic                      aw_full;
  logic                      aw_empty;
  logic     [     AW_CW-1:0] aw_count;
  logic                      aw_fire;
  logic                      wq_full;
  logic                      wq_empty;
  burst_t                    wq_head;
  logic                      wq_pop;
  logic     [     WQ_CW-1:0] wq_count;

  // Data channel
  logic                      current_valid_q;
  burst_t                    current_q;
  logic     [    BEAT_W-1:0] beat_q;
  logic     [    BEAT_W-1:0] last_beat;
  logic                      read_issue;
  logic                      read_valid_q;
  logic                      read_half_q;
  logic                      read_last_q;
  logic     [  STAGE_AW-1:0] read_addr;
  logic     [AXI_DATA_W-1:0] bank_rdata      [BEATS_PER_RECORD];
  beat_t                     out_push_data;
  beat_t                     out_head;
  logic                      out_full;
  logic                      out_empty;
  logic     [    OUT_CW-1:0] out_count;
  logic                      bready_q;

  // --------------------------------------------------------------------------
  // Burst choice
  // --------------------------------------------------------------------------

  gsb_rr_arbiter #(
      .N(NUM_RINGS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (burst_request),
      .accept     (choose),
      .grant      (grant_onehot),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign choose      = grant_valid && (outstanding_q < OUTSTAND_W'(MAX_BURSTS)) &&
      (aw_credit_q < AW_CW'(AW_DEPTH)) && (wq_credit_q < WQ_CW'(WQ_DEPTH));
  assign burst_grant = choose ? grant_onehot : '0;

  assign response_taken = m_axi_bvalid && bready_q && ring_busy[m_axi_bid];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (choose != response_taken) begin
      outstanding_q <= choose ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // Address and data queue slots are reserved at the choice, so neither
  // queue is ever offered a burst it cannot take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_credit_q <= '0;
    end else if (choose != aw_fire) begin
      aw_credit_q <= choose ? aw_credit_q + 1'b1 : aw_credit_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_credit_q <= '0;
    end else if (choose != wq_pop) begin
      wq_credit_q <= choose ? wq_credit_q + 1'b1 : wq_credit_q - 1'b1;
    end
  end

  assign outstanding = outstanding_q;

  // --------------------------------------------------------------------------
  // Burst address
  // --------------------------------------------------------------------------

  assign offset_index = burst_first[grant_index] &
      ((INDEX_W'(1) << ring_log2_size[grant_index]) - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_valid_q <= 1'b0;
    end else begin
      chosen_valid_q <= choose;
    end
  end

  always_ff @(posedge clk) begin
    if (choose) begin
      chosen_q.ring    <= grant_index;
      chosen_q.slot    <= burst_first[grant_index][STAGE_W-1:0];
      chosen_q.records <= burst_records[grant_index];
      chosen_base_q    <= ring_base[grant_index];
      chosen_offset_q  <= AXI_ADDR_W'({offset_index[LOG2_SIZE_MAX-1:0], RECORD_BYTES_LSB'(0)});
    end
  end

  gsb_time_add #(
      .WIDTH   (AXI_ADDR_W),
      .SEGMENTS(ADD_STAGES)
  ) u_address_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (chosen_base_q),
      .b       (chosen_offset_q),
      .carry_in(1'b0),
      .sum     (burst_addr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= '0;
    end else begin
      add_valid_q <= {add_valid_q[ADD_STAGES-2:0], chosen_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    add_burst_q[0] <= chosen_q;
    for (int s = 1; s < ADD_STAGES; s++) begin
      add_burst_q[s] <= add_burst_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Address channel
  // --------------------------------------------------------------------------

  assign aw_push_data.burst = add_burst_q[ADD_STAGES-1];
  assign aw_push_data.addr  = burst_addr;

  gsb_fifo #(
      .T    (address_t),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (add_valid_q[ADD_STAGES-1]),
      .wdata(aw_push_data),
      .full (aw_full),
      .pop  (aw_fire),
      .rdata(aw_head),
      .empty(aw_empty),
      .count(aw_count)
  );

  assign m_axi_awvalid = !aw_empty;
  assign m_axi_awid    = AXI_ID_W'(aw_head.burst.ring);
  assign m_axi_awaddr  = aw_head.addr;
  assign m_axi_awlen   = 8'({aw_head.burst.records, 1'b0} - 1'b1);
  assign m_axi_awsize  = 3'(BEAT_SIZE);
  assign m_axi_awburst = AXI_BURST_INCR;
  assign aw_fire       = m_axi_awvalid && m_axi_awready;

  // --------------------------------------------------------------------------
  // Data queue
  // --------------------------------------------------------------------------

  // A burst enters the data queue one cycle after its choice, in the order of
  // the address queue, and its beats never wait for the address handshake.
  // AXI4 lets the slave hold awready until it sees wvalid.
  gsb_fifo #(
      .T    (burst_t),
      .DEPTH(WQ_DEPTH)
  ) u_data_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (chosen_valid_q),
      .wdata(chosen_q),
      .full (wq_full),
      .pop  (wq_pop),
      .rdata(wq_head),
      .empty(wq_empty),
      .count(wq_count)
  );

  // --------------------------------------------------------------------------
  // Data beats from staging
  // --------------------------------------------------------------------------

  assign last_beat = BEAT_W'({current_q.records, 1'b0} - 1'b1);
  assign read_issue = current_valid_q &&
      ((OUT_CW + 1)'(out_count) + (OUT_CW + 1)'(read_valid_q) < (OUT_CW + 1)'(OUT_DEPTH));
  assign read_addr = {current_q.ring, current_q.slot + STAGE_W'(beat_q[BEAT_W-1:1])};
  assign wq_pop = !wq_empty && (!current_valid_q || (read_issue && beat_q == last_beat));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
      beat_q          <= '0;
    end else if (wq_pop) begin
      current_valid_q <= 1'b1;
      beat_q          <= '0;
    end else if (read_issue) begin
      current_valid_q <= beat_q != last_beat;
      beat_q          <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wq_pop) begin
      current_q <= wq_head;
    end
  end

  always_comb begin
    record_freed = '0;
    if (read_issue && beat_q[0]) begin
      record_freed[current_q.ring] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_half_q  <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= read_issue;
      read_half_q  <= beat_q[0];
      read_last_q  <= beat_q == last_beat;
    end
  end

  // Staging RAM, one bank per half record
  for (genvar h = 0; h < BEATS_PER_RECORD; h++) begin : g_bank
    gsb_sram_1r1w #(
        .WORDS(NUM_RINGS * STAGE_RECORDS),
        .WIDTH(AXI_DATA_W)
    ) u_stage (
        .clk  (clk),
        .ren  (read_issue && (beat_q[0] == 1'(h))),
        .raddr(read_addr),
        .rdata(bank_rdata[h]),
        .wen  (stage_wen),
        .waddr(stage_waddr),
        .wdata(stage_wdata[h*AXI_DATA_W+:AXI_DATA_W])
    );
  end

  assign out_push_data.last = read_last_q;
  assign out_push_data.data = bank_rdata[read_half_q];

  gsb_fifo #(
      .T    (beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_beat_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (read_valid_q),
      .wdata(out_push_data),
      .full (out_full),
      .pop  (m_axi_wvalid && m_axi_wready),
      .rdata(out_head),
      .empty(out_empty),
      .count(out_count)
  );

  assign m_axi_wvalid = !out_empty;
  assign m_axi_wdata  = out_head.data;
  assign m_axi_wlast  = out_head.last;
  assign m_axi_wstrb  = '1;

  // --------------------------------------------------------------------------
  // Write responses
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = bready_q;

  always_comb begin
    response_valid = '0;
    if (m_axi_bvalid && bready_q) begin
      response_valid[m_axi_bid] = 1'b1;
    end
  end

  assign response_error = m_axi_bresp[1];

  logic unused_counts;
  assign unused_counts = ^{aw_count, wq_count, aw_full, out_full, m_axi_bresp[0], offset_index[INDEX_W-1]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding_q) <= MAX_BURSTS);

  a_aw_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid_q[ADD_STAGES-1] |-> !aw_full);

  a_data_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) chosen_valid_q |-> !wq_full);

  a_beat_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_q |-> !out_full);

  a_awvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ));

  a_wvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  a_burst_in_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (int'(m_axi_awaddr[7:0]) + (int'(m_axi_awlen) + 1) * (AXI_DATA_W / 8)) <= 256);

  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen[0] && (m_axi_awlen < 8'd16));

  a_single_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(burst_grant));

  // Burst lengths logged in address order and in data order. The data of the
  // n-th burst must end with wlast after exactly the beats of the n-th
  // address, whichever channel completes first.
  localparam int unsigned ORDER_DEPTH = 64;

  logic        w_fire;
  int unsigned aw_bursts_q;
  int unsigned w_bursts_q;
  int unsigned w_beat_q;
  int unsigned aw_length_log     [ORDER_DEPTH];
  int unsigned w_length_log      [ORDER_DEPTH];
  logic        w_length_known;
  int unsigned w_length_expected;

  assign w_fire = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_bursts_q <= 0;
      w_bursts_q  <= 0;
      w_beat_q    <= 0;
    end else begin
      if (aw_fire) begin
        aw_length_log[aw_bursts_q%ORDER_DEPTH] <= int'(m_axi_awlen) + 1;
        aw_bursts_q                            <= aw_bursts_q + 1;
      end
      if (w_fire && m_axi_wlast) begin
        w_length_log[w_bursts_q%ORDER_DEPTH] <= w_beat_q + 1;
        w_bursts_q                           <= w_bursts_q + 1;
        w_beat_q                             <= 0;
      end else if (w_fire) begin
        w_beat_q <= w_beat_q + 1;
      end
    end
  end

  always_comb begin
    w_length_known    = 1'b0;
    w_length_expected = 0;
    if (aw_bursts_q > w_bursts_q) begin
      w_length_known    = 1'b1;
      w_length_expected = aw_length_log[w_bursts_q%ORDER_DEPTH];
    end else if (aw_fire && aw_bursts_q == w_bursts_q) begin
      w_length_known    = 1'b1;
      w_length_expected = int'(m_axi_awlen) + 1;
    end
  end

  a_wlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && w_length_known |-> m_axi_wlast == (w_beat_q + 1 == w_length_expected));

  a_burst_beat_limit :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_beat_q < 16);

  a_address_after_its_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && w_bursts_q > aw_bursts_q |->
      int'(m_axi_awlen) + 1 == w_length_log[aw_bursts_q%ORDER_DEPTH]);

  a_address_during_its_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && w_bursts_q == aw_bursts_q |-> w_beat_q <= int'(m_axi_awlen));

  a_order_log_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_bursts_q - w_bursts_q < ORDER_DEPTH) || (w_bursts_q - aw_bursts_q < ORDER_DEPTH));

`endif

endmodule
