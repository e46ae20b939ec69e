// ============================================================================
// gsb_dma_regs.sv : record DMA registers and counters
// ============================================================================

module gsb_dma_regs
  import gsb_pkg::*;
  import gsb_dma_pkg::*;
#(
    parameter type reg_req_t = gsb_reg_req_t,
    parameter type reg_rsp_t = gsb_reg_rsp_t,
    parameter int unsigned NUM_RINGS = 4,
    parameter int unsigned OUTSTAND_W = 6
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    output gsb_dma_ring_cfg_t    ring_cfg   [NUM_RINGS],
    input  gsb_dma_ring_status_t ring_status[NUM_RINGS],
    input  logic [OUTSTAND_W-1:0] outstanding,

    output logic irq_dma_ring
);

  localparam int unsigned RING_SEL_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;
  localparam int unsigned BASE_LSB = 8;
  localparam int unsigned WORD_W = REG_DATA_W;

  // Settings
  logic     [        NUM_RINGS-1:0] enable_q;
  logic     [        NUM_RINGS-1:0] enable_set_q;
  logic     [      LOG2_SIZE_W-1:0] log2_size_q      [NUM_RINGS];
  logic     [AXI_ADDR_W-1:BASE_LSB] base_q           [NUM_RINGS];
  logic     [          INDEX_W-1:0] read_index_q     [NUM_RINGS];
  logic     [          TIMER_W-1:0] flush_timeout_q  [NUM_RINGS];
  logic     [      IRQ_COUNT_W-1:0] irq_count_q      [NUM_RINGS];
  logic     [          TIMER_W-1:0] irq_timeout_q    [NUM_RINGS];
  logic     [        NUM_RINGS-1:0] irq_moderation_q;
  logic     [        NUM_RINGS-1:0] irq_error_q;
  logic                             irq_q;

  // Counters
  logic     [           WORD_W-1:0] written_lo_q     [NUM_RINGS];
  logic     [           WORD_W-1:0] written_hi_q     [NUM_RINGS];
  logic     [        NUM_RINGS-1:0] written_carry_q;
  logic     [           WORD_W-1:0] written_snap_q   [NUM_RINGS];
  logic     [        NUM_RINGS-1:0] snap_pending_q;
  logic     [           WORD_W-1:0] counter_q        [NUM_RINGS] [COUNT_NUM];
  logic     [           WORD_W-1:0] stray_q;
  logic     [             WORD_W:0] written_sum      [NUM_RINGS];

  // Access
  reg_rsp_t                         rsp_q;
  logic                             access;
  logic                             write;
  logic                             read;
  logic     [       DMA_WORD_W-1:0] word_offset;
  logic     [       DMA_PAGE_W-1:0] page;
  logic                             global_page;
  logic                             ring_page;
  logic     [       RING_SEL_W-1:0] ring_sel;
  logic                             error;
  logic     [           WORD_W-1:0] rdata;
  logic                             clear;
  logic                             ring_write;
  logic                             ring_static;
  logic     [           WORD_W-1:0] wdata;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  assign access      = reg_req.valid && !rsp_q.ready;
  assign write       = access && reg_req.write;
  assign read        = access && !reg_req.write;
  assign wdata       = reg_req.wdata;
  assign word_offset = reg_req.addr[DMA_WORD_W-1:0];
  assign page        = reg_req.addr[DMA_PAGE_LSB+:DMA_PAGE_W];
  assign global_page = !reg_req.addr[SHADOW_BIT] && (page == '0);
  assign ring_page   = !reg_req.addr[SHADOW_BIT] && (page != '0) && (int'(page) <= NUM_RINGS);
  assign ring_sel    = RING_SEL_W'(page - 1'b1);
  assign ring_static = enable_q[ring_sel] || ring_status[ring_sel].busy;

  // --------------------------------------------------------------------------
  // Read data and errors
  // --------------------------------------------------------------------------

  always_comb begin
    error = 1'b0;
    rdata = '0;
    if (global_page) begin
      unique case (word_offset)
        DMA_CONTROL: rdata = '0;
        DMA_STATUS: begin
          for (int r = 0; r < NUM_RINGS; r++) begin
            rdata[r]                    = enable_q[r];
            rdata[STATUS_STOPPED_LSB+r] = ring_status[r].stopped;
            rdata[STATUS_BUSY_LSB+r]    = ring_status[r].busy;
          end
          rdata[STATUS_OUTSTANDING_LSB+:OUTSTAND_W] = outstanding;
          error = reg_req.write;
        end
        DMA_IRQ_STATUS: begin
          rdata[NUM_RINGS-1:0]            = irq_moderation_q;
          rdata[IRQ_ERROR_LSB+:NUM_RINGS] = irq_error_q;
        end
        DMA_STRAY_RESPONSES: begin
          rdata = stray_q;
          error = reg_req.write;
        end
        default:     error = 1'b1;
      endcase
    end else if (ring_page) begin
      unique case (word_offset)
        RING_CONTROL: begin
          rdata[0] = enable_q[ring_sel];
          error    = reg_req.write && wdata[0] && !enable_q[ring_sel] &&
              ring_status[ring_sel].busy;
        end
        RING_SIZE: begin
          rdata = WORD_W'(log2_size_q[ring_sel]);
          error = reg_req.write && (ring_static ||
              (wdata[LOG2_SIZE_W-1:0] < LOG2_SIZE_W'(LOG2_SIZE_MIN)) ||
              (wdata[LOG2_SIZE_W-1:0] > LOG2_SIZE_W'(LOG2_SIZE_MAX)));
        end
        RING_BASE_LO: begin
          rdata = {base_q[ring_sel][WORD_W-1:BASE_LSB], BASE_LSB'(0)};
          error = reg_req.write && ring_static;
        end
        RING_BASE_HI: begin
          rdata = base_q[ring_sel][AXI_ADDR_W-1:WORD_W];
          error = reg_req.write && ring_static;
        end
        RING_WRITE_INDEX: begin
          rdata = WORD_W'(ring_status[ring_sel].write_index);
          error = reg_req.write;
        end
        RING_READ_INDEX:    rdata = WORD_W'(read_index_q[ring_sel]);
        RING_FLUSH_TIMEOUT: rdata = WORD_W'(flush_timeout_q[ring_sel]);
        RING_IRQ_COUNT:     rdata = WORD_W'(irq_count_q[ring_sel]);
        RING_IRQ_TIMEOUT:   rdata = WORD_W'(irq_timeout_q[ring_sel]);
        RING_RECORD_NUMBER: begin
          rdata = ring_status[ring_sel].record_number;
          error = reg_req.write;
        end
        RING_WRITTEN_LO: begin
          rdata = written_lo_q[ring_sel];
          error = reg_req.write;
        end
        RING_WRITTEN_HI: begin
          rdata = written_snap_q[ring_sel];
          error = reg_req.write;
        end
        RING_DROP_FULL: begin
          rdata = counter_q[ring_sel][COUNT_DROP_FULL];
          error = reg_req.write;
        end
        RING_DROP_STAGING: begin
          rdata = counter_q[ring_sel][COUNT_DROP_STAGING];
          error = reg_req.write;
        end
        RING_DROP_STOPPED: begin
          rdata = counter_q[ring_sel][COUNT_DROP_STOPPED];
          error = reg_req.write;
        end
        RING_ERRORS: begin
          rdata = counter_q[ring_sel][COUNT_ERRORS];
          error = reg_req.write;
        end
        default:            error = 1'b1;
      endcase
    end else begin
      error = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= access;
      rsp_q.error <= access && error;
      rsp_q.rdata <= (read && !error) ? rdata : '0;
    end
  end

  assign reg_rsp = rsp_q;

  // --------------------------------------------------------------------------
  // Ring settings
  // --------------------------------------------------------------------------

  assign ring_write = write && !error && ring_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= '0;
      enable_set_q <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        log2_size_q[r]     <= LOG2_SIZE_W'(LOG2_SIZE_MIN);
        base_q[r]          <= '0;
        read_index_q[r]    <= '0;
        flush_timeout_q[r] <= '0;
        irq_count_q[r]     <= '0;
        irq_timeout_q[r]   <= '0;
      end
    end else begin
      enable_set_q <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_write && ring_sel == RING_SEL_W'(r)) begin
          unique case (word_offset)
            RING_CONTROL: begin
              enable_q[r]     <= wdata[0];
              enable_set_q[r] <= wdata[0] && !enable_q[r];
              if (wdata[0] && !enable_q[r]) begin
                read_index_q[r] <= '0;
              end
            end
            RING_SIZE:          log2_size_q[r] <= wdata[LOG2_SIZE_W-1:0];
            RING_BASE_LO:       base_q[r][WORD_W-1:BASE_LSB] <= wdata[WORD_W-1:BASE_LSB];
            RING_BASE_HI:       base_q[r][AXI_ADDR_W-1:WORD_W] <= wdata;
            RING_READ_INDEX:    read_index_q[r] <= wdata[INDEX_W-1:0];
            RING_FLUSH_TIMEOUT: flush_timeout_q[r] <= wdata[TIMER_W-1:0];
            RING_IRQ_COUNT:     irq_count_q[r] <= wdata[IRQ_COUNT_W-1:0];
            RING_IRQ_TIMEOUT:   irq_timeout_q[r] <= wdata[TIMER_W-1:0];
            default:            ;
          endcase
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_cfg
    assign ring_cfg[r].enable        = enable_q[r];
    assign ring_cfg[r].enable_set    = enable_set_q[r];
    assign ring_cfg[r].log2_size     = log2_size_q[r];
    assign ring_cfg[r].base          = {base_q[r], BASE_LSB'(0)};
    assign ring_cfg[r].read_index    = read_index_q[r];
    assign ring_cfg[r].flush_timeout = flush_timeout_q[r];
    assign ring_cfg[r].irq_count     = irq_count_q[r];
    assign ring_cfg[r].irq_timeout   = irq_timeout_q[r];
  end

  // --------------------------------------------------------------------------
  // Interrupt status
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_moderation_q <= '0;
      irq_error_q      <= '0;
      irq_q            <= 1'b0;
    end else begin
      irq_q <= 1'b0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_status[r].moderation_event) begin
          irq_moderation_q[r] <= 1'b1;
        end else if (write && !error && global_page && word_offset == DMA_IRQ_STATUS &&
                     wdata[r]) begin
          irq_moderation_q[r] <= 1'b0;
        end
        if (ring_status[r].error_event) begin
          irq_error_q[r] <= 1'b1;
        end else if (write && !error && global_page && word_offset == DMA_IRQ_STATUS &&
                     wdata[IRQ_ERROR_LSB+r]) begin
          irq_error_q[r] <= 1'b0;
        end
        if (ring_status[r].moderation_event || ring_status[r].error_event) begin
          irq_q <= 1'b1;
        end
      end
    end
  end

  assign irq_dma_ring = irq_q;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  assign clear = write && !error && global_page && (word_offset == DMA_CONTROL) && wdata[0];

  // The carry out of the low word is added to the high word one cycle later.
  // A WRITTEN_LO read takes the high word in the cycle after, which then holds
  // exactly the carries of the low word it returned.
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_written
    assign written_sum[r] = {1'b0, written_lo_q[r]} + (WORD_W + 1)'(ring_status[r].written_records);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_lo_q[r]    <= '0;
        written_hi_q[r]    <= '0;
        written_carry_q[r] <= 1'b0;
      end else if (clear) begin
        written_lo_q[r]    <= '0;
        written_hi_q[r]    <= '0;
        written_carry_q[r] <= 1'b0;
      end else begin
        if (ring_status[r].written) begin
          written_lo_q[r] <= written_sum[r][WORD_W-1:0];
        end
        written_carry_q[r] <= ring_status[r].written && written_sum[r][WORD_W];
        if (written_carry_q[r]) begin
          written_hi_q[r] <= written_hi_q[r] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snap_pending_q[r] <= 1'b0;
        written_snap_q[r] <= '0;
      end else begin
        snap_pending_q[r] <= read && ring_page && ring_sel == RING_SEL_W'(r) &&
            word_offset == RING_WRITTEN_LO;
        if (snap_pending_q[r]) begin
          written_snap_q[r] <= written_hi_q[r];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int c = 0; c < COUNT_NUM; c++) begin
          counter_q[r][c] <= '0;
        end
      end else begin
        for (int c = 0; c < COUNT_NUM; c++) begin
          if (clear) begin
            counter_q[r][c] <= '0;
          end else if (ring_status[r].count_events[c] && counter_q[r][c] != '1) begin
            counter_q[r][c] <= counter_q[r][c] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_q <= '0;
    end else if (clear) begin
      stray_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_status[r].stray && stray_q != '1) begin
          stray_q <= stray_q + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_response_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_q.ready |=> !rsp_q.ready);

  a_response_only_to_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_q.ready |-> $past(reg_req.valid));

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_assert
    logic [LOG2_SIZE_W-1:0] size_prev_q;
    logic [ AXI_ADDR_W-1:0] base_prev_q;
    logic                   enable_prev_q;

    always_ff @(posedge clk) begin
      size_prev_q   <= log2_size_q[r];
      base_prev_q   <= ring_cfg[r].base;
      enable_prev_q <= enable_q[r];
    end

    a_static_while_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        enable_q[r] && enable_prev_q |->
        size_prev_q == log2_size_q[r] && base_prev_q == ring_cfg[r].base);

    a_size_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(log2_size_q[r]) >= LOG2_SIZE_MIN && int'(log2_size_q[r]) <= LOG2_SIZE_MAX);
  end
`endif

endmodule
