// ============================================================================
// gsb_dma_pkg.sv : record DMA widths, bursts and register map
// ============================================================================

package gsb_dma_pkg;

  import gsb_pkg::*;

  // --------------------------------------------------------------------------
  // Rings and bursts
  // --------------------------------------------------------------------------

  localparam int unsigned LOG2_SIZE_W = 5;
  localparam int unsigned LOG2_SIZE_MIN = 3;
  localparam int unsigned LOG2_SIZE_MAX = 20;
  localparam int unsigned INDEX_W = LOG2_SIZE_MAX + 1;  // modulo 2S
  localparam int unsigned RECORD_NUMBER_W = 32;
  localparam int unsigned RECORD_BYTES_LSB = 5;  // 32-byte records
  localparam int unsigned BURST_RECORDS = 8;  // 256 bytes
  localparam int unsigned BURST_RECORDS_W = 4;  // 1 to 8
  localparam int unsigned BEAT_SIZE = 4;  // awsize, 16 bytes
  localparam int unsigned BEATS_PER_RECORD = RECORD_W / AXI_DATA_W;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned IRQ_COUNT_W = 16;
  localparam int unsigned PENDING_W = IRQ_COUNT_W + 1;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam int unsigned DMA_PAGE_LSB = 8;
  localparam int unsigned DMA_PAGE_W = 7;  // address bits [14:8]
  localparam int unsigned DMA_WORD_W = 8;  // byte offset inside a page

  localparam logic [DMA_WORD_W-1:0] DMA_CONTROL = 8'h00;
  localparam logic [DMA_WORD_W-1:0] DMA_STATUS = 8'h04;
  localparam logic [DMA_WORD_W-1:0] DMA_IRQ_STATUS = 8'h08;
  localparam logic [DMA_WORD_W-1:0] DMA_STRAY_RESPONSES = 8'h0C;

  localparam logic [DMA_WORD_W-1:0] RING_CONTROL = 8'h00;
  localparam logic [DMA_WORD_W-1:0] RING_SIZE = 8'h04;
  localparam logic [DMA_WORD_W-1:0] RING_BASE_LO = 8'h08;
  localparam logic [DMA_WORD_W-1:0] RING_BASE_HI = 8'h0C;
  localparam logic [DMA_WORD_W-1:0] RING_WRITE_INDEX = 8'h10;
  localparam logic [DMA_WORD_W-1:0] RING_READ_INDEX = 8'h14;
  localparam logic [DMA_WORD_W-1:0] RING_FLUSH_TIMEOUT = 8'h18;
  localparam logic [DMA_WORD_W-1:0] RING_IRQ_COUNT = 8'h1C;
  localparam logic [DMA_WORD_W-1:0] RING_IRQ_TIMEOUT = 8'h20;
  localparam logic [DMA_WORD_W-1:0] RING_RECORD_NUMBER = 8'h24;
  localparam logic [DMA_WORD_W-1:0] RING_WRITTEN_LO = 8'h30;
  localparam logic [DMA_WORD_W-1:0] RING_WRITTEN_HI = 8'h34;
  localparam logic [DMA_WORD_W-1:0] RING_DROP_FULL = 8'h38;
  localparam logic [DMA_WORD_W-1:0] RING_DROP_STAGING = 8'h3C;
  localparam logic [DMA_WORD_W-1:0] RING_DROP_STOPPED = 8'h40;
  localparam logic [DMA_WORD_W-1:0] RING_ERRORS = 8'h44;

  localparam int unsigned STATUS_STOPPED_LSB = 4;
  localparam int unsigned STATUS_BUSY_LSB = 8;
  localparam int unsigned STATUS_OUTSTANDING_LSB = 16;
  localparam int unsigned IRQ_ERROR_LSB = 4;

  // Per-ring 32-bit counters
  typedef enum int unsigned {
    COUNT_DROP_FULL    = 0,
    COUNT_DROP_STAGING = 1,
    COUNT_DROP_STOPPED = 2,
    COUNT_ERRORS       = 3,
    COUNT_NUM          = 4
  } gsb_dma_count_e;

  // --------------------------------------------------------------------------
  // Ring settings and status
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                   enable;
    logic                   enable_set;     // one cycle, ENABLE went from 0 to 1
    logic [LOG2_SIZE_W-1:0] log2_size;
    logic [AXI_ADDR_W-1:0]  base;
    logic [INDEX_W-1:0]     read_index;
    logic [TIMER_W-1:0]     flush_timeout;
    logic [IRQ_COUNT_W-1:0] irq_count;
    logic [TIMER_W-1:0]     irq_timeout;
  } gsb_dma_ring_cfg_t;

  typedef struct packed {
    logic                       stopped;
    logic                       busy;
    logic [INDEX_W-1:0]         write_index;
    logic [RECORD_NUMBER_W-1:0] record_number;
    logic                       written;           // an OKAY response moved the write index
    logic [BURST_RECORDS_W-1:0] written_records;
    logic                       moderation_event;
    logic                       error_event;       // the ring stopped
    logic                       stray;
    logic [COUNT_NUM-1:0]       count_events;
  } gsb_dma_ring_status_t;

endpackage
