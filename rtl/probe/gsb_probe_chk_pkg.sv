// ============================================================================
// gsb_probe_chk_pkg.sv : probe checker settings, events and offsets
// ============================================================================

package gsb_probe_chk_pkg;

  import gsb_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned WINDOW_FRAMES = 64;  // sequence window bitmap
  localparam int unsigned BIT_CNT_W = 7;  // payload bits of one word, 0 to 64
  localparam int unsigned RUN_W = 8;
  localparam int unsigned LOCK_WINDOW_W = 16;
  localparam int unsigned THRESHOLD_W = 16;
  localparam int unsigned WINDOW_ERR_W = THRESHOLD_W + 1;
  localparam int unsigned PRBS_STATE_W = 31;

  // Counters: a low segment and a high segment with a pending carry
  localparam int unsigned CNT_LOW_W = 24;
  localparam int unsigned CNT_HIGH_W = 40;
  localparam int unsigned CNT_PEND_W = 9;
  localparam int unsigned FRAME_CNT_W = 48;
  localparam int unsigned BIT_COUNTER_W = 64;

  localparam logic [RUN_W-1:0] LOCK_RUN_RESET = 8'd8;
  localparam logic [LOCK_WINDOW_W-1:0] LOCK_WINDOW_RESET = 16'd64;
  localparam logic [THRESHOLD_W-1:0] LOCK_THRESHOLD_RESET = 16'd8;

  // --------------------------------------------------------------------------
  // Stream settings
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic              enable;
    logic [PORT_W-1:0] port;
    gsb_prbs_e         order;
  } gsb_pchk_stream_cfg_t;

  localparam int unsigned STREAM_EN_BIT = 0;
  localparam int unsigned STREAM_PORT_LSB = 4;
  localparam int unsigned STREAM_ORDER_LSB = 8;

  // --------------------------------------------------------------------------
  // Counter events
  // --------------------------------------------------------------------------

  typedef enum int unsigned {
    SCNT_RECEIVED  = 0,
    SCNT_LOST      = 1,
    SCNT_DUPLICATE = 2,
    SCNT_REORDERED = 3,
    SCNT_LATE      = 4,
    SCNT_BAD       = 5,
    SCNT_FLUSHED   = 6,
    SCNT_NUM       = 7
  } gsb_pchk_scnt_e;

  typedef enum int unsigned {
    LCNT_CHECKED_BITS  = 0,
    LCNT_ERROR_BITS    = 1,
    LCNT_UNLOCKED_BITS = 2,
    LCNT_LOCK_GAINS    = 3,
    LCNT_LOCK_LOSSES   = 4,
    LCNT_FRAMES        = 5,
    LCNT_MISROUTED     = 6,
    LCNT_RESEEDS       = 7,
    LCNT_NUM           = 8
  } gsb_pchk_lcnt_e;

  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    logic                received;
    logic                duplicate;
    logic                reordered;
    logic                late;
    logic                bad;
    logic                flushed;
    logic [SEQ_W-1:0]    lost;
  } gsb_pchk_seq_event_t;

  typedef struct packed {
    logic [BIT_CNT_W-1:0] checked_bits;
    logic [BIT_CNT_W-1:0] error_bits;
    logic [BIT_CNT_W-1:0] unlocked_bits;
    logic                 lock_gain;
    logic                 lock_loss;
    logic                 frame;
    logic                 misrouted;
    logic                 reseed;
  } gsb_pchk_lane_event_t;

  // --------------------------------------------------------------------------
  // Register offsets
  // --------------------------------------------------------------------------

  localparam int unsigned PCHK_OFFSET_W = 16;

  localparam logic [PCHK_OFFSET_W-1:0] PCHK_CONTROL = 16'h0000;
  localparam logic [PCHK_OFFSET_W-1:0] PCHK_STATUS = 16'h0004;
  localparam logic [PCHK_OFFSET_W-1:0] PCHK_LOCK_RUN = 16'h0008;
  localparam logic [PCHK_OFFSET_W-1:0] PCHK_LOCK_WINDOW = 16'h000C;
  localparam logic [PCHK_OFFSET_W-1:0] PCHK_LOCK_THRESHOLD = 16'h0010;

  localparam logic [PCHK_OFFSET_W-1:0] PCHK_STREAM_CNT_BASE = 16'h0100;
  localparam logic [PCHK_OFFSET_W-1:0] PCHK_LANE_CNT_BASE = 16'h0400;
  localparam logic [PCHK_OFFSET_W-1:0] PCHK_ACTIVE_BASE = 16'h1000;
  localparam logic [PCHK_OFFSET_W-1:0] PCHK_SHADOW_BASE = 16'h8000;
  localparam int unsigned PCHK_BLOCK_STRIDE_LSB = 6;  // 0x40 per stream or lane
  localparam int unsigned PCHK_SLOT_STRIDE_LSB = 8;  // 0x100 per settings slot
  localparam int unsigned PCHK_EXPECTED_INDEX = 7;  // counter slot 7 of a stream

  localparam int unsigned PCHK_CLEAR_BIT = 0;
  localparam int unsigned PCHK_RESTART_LSB = 8;

endpackage
