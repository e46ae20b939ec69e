// ============================================================================
// gsb_dma_ring.sv : one host ring, indexes, staging, flush and moderation
// ============================================================================

module gsb_dma_ring
  import gsb_pkg::*;
  import gsb_dma_pkg::*;
#(
    parameter  int unsigned STAGE_RECORDS = 64,
    parameter  int unsigned MAX_BURSTS    = 32,
    localparam int unsigned STAGE_W       = $clog2(STAGE_RECORDS)
) (
    input logic clk,
    input logic rst_n,

    input gsb_dma_ring_cfg_t cfg,

    // Admission
    input  logic record_valid,
    output logic accept,

    // Burst choice
    output logic                       burst_request,
    output logic [BURST_RECORDS_W-1:0] burst_records,
    output logic [        INDEX_W-1:0] burst_first,
    input  logic                       burst_grant,

    // Staging slots read out by the write channel
    input logic record_freed,

    // Write responses of this ID
    input logic response_valid,
    input logic response_error,

    output gsb_dma_ring_status_t status
);

  localparam int unsigned FIFO_CW = $clog2(MAX_BURSTS + 1);

  logic [RECORD_NUMBER_W-1:0] accepted_q;
  logic [        INDEX_W-1:0] issued_q;
  logic [          STAGE_W:0] freed_q;
  logic [        INDEX_W-1:0] written_q;
  logic                       stopped_q;
  logic                       accepted_prev_q;
  logic                       full_q;
  logic                       almost_full_q;

  logic [        INDEX_W-1:0] index_mask_q;
  logic [        INDEX_W-1:0] size_bit_q;
  logic [        INDEX_W-1:0] size_less_one_q;

  logic                       active;
  logic                       ring_full;
  logic [          STAGE_W:0] stage_used;
  logic                       stage_full;
  logic [        INDEX_W-1:0] used;

  logic [          STAGE_W:0] unissued;
  logic [BURST_RECORDS_W-1:0] to_boundary;
  logic                       whole_burst;
  logic                       request_q;
  logic [BURST_RECORDS_W-1:0] records_q;
  logic [        TIMER_W-1:0] flush_timer_q;
  logic                       flush_due_q;

  logic                       fifo_full;
  logic                       fifo_empty;
  logic [BURST_RECORDS_W-1:0] fifo_records;
  logic [        FIFO_CW-1:0] fifo_count;
  logic                       response_taken;
  logic                       stray;
  logic                       written;
  logic                       stop;

  logic [      PENDING_W-1:0] pending_q;
  logic [        TIMER_W-1:0] irq_timer_q;
  logic                       moderation_fire;
  logic                       moderation_event_q;
  logic                       error_event_q;
  logic                       written_event_q;
  logic [BURST_RECORDS_W-1:0] written_records_q;
  logic                       stray_q;
  logic [      COUNT_NUM-1:0] count_events_q;

  // --------------------------------------------------------------------------
  // Size masks
  // --------------------------------------------------------------------------

  // The size is static while the ring is enabled, so the masks are registered
  // every cycle without a hazard.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_mask_q    <= INDEX_W'(2 ** (LOG2_SIZE_MIN + 1) - 1);
      size_bit_q      <= INDEX_W'(2 ** LOG2_SIZE_MIN);
      size_less_one_q <= INDEX_W'(2 ** LOG2_SIZE_MIN - 1);
    end else begin
      index_mask_q    <= (INDEX_W'(1) << (cfg.log2_size + 1'b1)) - 1'b1;
      size_bit_q      <= INDEX_W'(1) << cfg.log2_size;
      size_less_one_q <= (INDEX_W'(1) << cfg.log2_size) - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------

  assign active     = cfg.enable && !cfg.enable_set && !stopped_q;
  assign stage_used = accepted_q[STAGE_W:0] - freed_q;
  assign stage_full = stage_used[STAGE_W];
  assign ring_full  = accepted_prev_q ? almost_full_q : full_q;
  assign accept     = record_valid && active && !ring_full && !stage_full;

  // The full flags lag the accept index by one cycle, and the record accepted
  // in that cycle is allowed for through the almost-full flag.
  assign used       = (accepted_q[INDEX_W-1:0] - cfg.read_index) & index_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q          <= 1'b0;
      almost_full_q   <= 1'b0;
      accepted_prev_q <= 1'b0;
    end else if (cfg.enable_set) begin
      full_q          <= 1'b0;
      almost_full_q   <= 1'b0;
      accepted_prev_q <= 1'b0;
    end else begin
      full_q          <= (used & size_bit_q) != '0;
      almost_full_q   <= ((used & size_bit_q) != '0) || (used == size_less_one_q);
      accepted_prev_q <= accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else if (cfg.enable_set) begin
      accepted_q <= '0;
    end else if (accept) begin
      accepted_q <= accepted_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else if (cfg.enable_set) begin
      freed_q <= '0;
    end else if (record_freed) begin
      freed_q <= freed_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Burst request
  // --------------------------------------------------------------------------

  assign unissued    = accepted_q[STAGE_W:0] - issued_q[STAGE_W:0];
  assign to_boundary = BURST_RECORDS_W'(BURST_RECORDS) - BURST_RECORDS_W'(issued_q[2:0]);
  assign whole_burst = unissued >= (STAGE_W + 1)'(to_boundary);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      records_q <= '0;
    end else begin
      request_q <= active && !burst_grant && !fifo_full && !cfg.enable_set &&
          (whole_burst || (flush_due_q && unissued != '0));
      records_q <= whole_burst ? to_boundary : BURST_RECORDS_W'(unissued);
    end
  end

  assign burst_request = request_q && active;
  assign burst_records = records_q;
  assign burst_first   = issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (cfg.enable_set) begin
      issued_q <= '0;
    end else if (burst_grant) begin
      issued_q <= issued_q + INDEX_W'(records_q);
    end
  end

  // Flush timer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_timer_q <= '0;
      flush_due_q   <= 1'b0;
    end else begin
      if (!active || burst_grant || unissued == '0 || cfg.enable_set) begin
        flush_timer_q <= '0;
      end else if (flush_timer_q != '1) begin
        flush_timer_q <= flush_timer_q + 1'b1;
      end
      flush_due_q <= (cfg.flush_timeout != '0) && (flush_timer_q >= cfg.flush_timeout) &&
          !burst_grant;
    end
  end

  // --------------------------------------------------------------------------
  // Outstanding bursts and responses
  // --------------------------------------------------------------------------

  gsb_fifo #(
      .T    (logic [BURST_RECORDS_W-1:0]),
      .DEPTH(MAX_BURSTS)
  ) u_outstanding (
      .clk  (clk),
      .rst_n(rst_n),
      .push (burst_grant),
      .wdata(records_q),
      .full (fifo_full),
      .pop  (response_taken),
      .rdata(fifo_records),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  assign response_taken = response_valid && !fifo_empty;
  assign stray          = response_valid && fifo_empty;
  assign written        = response_taken && !response_error && active;
  assign stop           = response_taken && response_error && active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (cfg.enable_set) begin
      written_q <= '0;
    end else if (written) begin
      written_q <= written_q + INDEX_W'(fifo_records);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (cfg.enable_set) begin
      stopped_q <= 1'b0;
    end else if (stop) begin
      stopped_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Interrupt moderation
  // --------------------------------------------------------------------------

  // A disabled ring keeps its count and timer, so its events still fire. The
  // cycle that sets ENABLE clears the count instead of raising an event.
  assign moderation_fire = !cfg.enable_set &&
      (((cfg.irq_count != '0) && (pending_q >= PENDING_W'(cfg.irq_count))) ||
       ((cfg.irq_timeout != '0) && (pending_q != '0) && (irq_timer_q >= cfg.irq_timeout)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q   <= '0;
      irq_timer_q <= '0;
    end else if (cfg.enable_set) begin
      pending_q   <= '0;
      irq_timer_q <= '0;
    end else begin
      if (moderation_fire) begin
        pending_q <= written ? PENDING_W'(fifo_records) : '0;
      end else if (written && !pending_q[PENDING_W-1]) begin
        pending_q <= pending_q + PENDING_W'(fifo_records);
      end

      if (moderation_fire || pending_q == '0) begin
        irq_timer_q <= '0;
      end else if (irq_timer_q != '1) begin
        irq_timer_q <= irq_timer_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status and events
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moderation_event_q <= 1'b0;
      error_event_q      <= 1'b0;
      written_event_q    <= 1'b0;
      written_records_q  <= '0;
      stray_q            <= 1'b0;
      count_events_q     <= '0;
    end else begin
      moderation_event_q                 <= moderation_fire;
      error_event_q                      <= stop;
      written_event_q                    <= written;
      written_records_q                  <= written ? fifo_records : '0;
      stray_q                            <= stray;
      count_events_q[COUNT_DROP_STOPPED] <= record_valid && !active;
      count_events_q[COUNT_DROP_FULL]    <= record_valid && active && ring_full;
      count_events_q[COUNT_DROP_STAGING] <= record_valid && active && !ring_full && stage_full;
      count_events_q[COUNT_ERRORS]       <= response_taken && response_error;
    end
  end

  assign status.stopped          = stopped_q;
  assign status.busy             = !fifo_empty;
  assign status.write_index      = written_q & index_mask_q;
  assign status.record_number    = accepted_q;
  assign status.written          = written_event_q;
  assign status.written_records  = written_records_q;
  assign status.moderation_event = moderation_event_q;
  assign status.error_event      = error_event_q;
  assign status.stray            = stray_q;
  assign status.count_events     = count_events_q;

  logic unused_inputs;
  assign unused_inputs = ^{fifo_count, cfg.base};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) burst_grant |-> burst_request);

  a_burst_within_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_grant |-> (records_q != '0) && (records_q <= to_boundary));

  a_burst_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_grant |-> (STAGE_W + 1)'(records_q) <= unissued);

  a_staging_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(stage_used) <= STAGE_RECORDS);

  a_freed_not_past_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_freed |-> (issued_q[STAGE_W:0] - freed_q) != '0);

  a_ring_never_overfilled :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.enable && !cfg.enable_set |-> used <= size_bit_q);

  a_no_response_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) burst_grant |-> !fifo_full);
`endif

endmodule
