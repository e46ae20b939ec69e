// ============================================================================
// gsb_probe_gen_pkg.sv : probe generator settings and register offsets
// ============================================================================

package gsb_probe_gen_pkg;

  import gsb_pkg::*;

  localparam int unsigned MAC_W = 48;
  localparam int unsigned GAP_CYCLES_W = 32;
  localparam int unsigned WORD_INDEX_W = 11;  // 1,152 words in a 9,216-byte frame
  localparam int unsigned PRBS_STATE_W = 31;
  localparam int unsigned HEADER_WORDS = 4;
  localparam int unsigned FCS_BYTES = 4;

  typedef struct packed {
    logic                    enable;
    gsb_prbs_e               prbs;
    logic [STREAM_W-1:0]     stream;
    logic [GAP_CYCLES_W-1:0] interval;
    logic [LEN_W-1:0]        length;
    logic [MAC_W-1:0]        dst_mac;
    logic [MAC_W-1:0]        src_mac;
  } gsb_probe_lane_cfg_t;

  localparam gsb_probe_lane_cfg_t PROBE_LANE_CFG_RESET = '{
      enable: 1'b0,
      prbs: PRBS7,
      stream: '0,
      interval: '0,
      length: LEN_W'(MIN_FRAME),
      dst_mac: '0,
      src_mac: '0
  };

  // LANE_CONTROL fields
  localparam int unsigned LANE_ENABLE_BIT = 0;
  localparam int unsigned LANE_PRBS_LSB = 4;
  localparam int unsigned LANE_STREAM_LSB = 8;

  // Register offsets
  localparam int unsigned PGEN_OFFSET_W = 16;

  localparam logic [PGEN_OFFSET_W-1:0] PGEN_CONTROL = 16'h0000;
  localparam logic [PGEN_OFFSET_W-1:0] PGEN_STATUS = 16'h0004;
  localparam logic [PGEN_OFFSET_W-1:0] PGEN_ETHERTYPE = 16'h0008;

  // Counters at 0x0100 + lane * 0x10
  localparam logic [PGEN_OFFSET_W-1:0] PGEN_COUNTER_BASE = 16'h0100;
  localparam int unsigned PGEN_COUNTER_LANE_LSB = 4;
  localparam int unsigned PGEN_COUNTER_SEL_W = 2;

  typedef enum logic [PGEN_COUNTER_SEL_W-1:0] {
    COUNTER_FRAMES_LO = 2'd0,
    COUNTER_FRAMES_HI = 2'd1,
    COUNTER_ABANDONED = 2'd2,
    COUNTER_SEQUENCE  = 2'd3
  } gsb_pgen_counter_e;

  // Lane settings at 0x8000 + lane * 0x20 (shadow) and
  // 0x1000 + slot * 0x100 + lane * 0x20 (active)
  localparam logic [PGEN_OFFSET_W-1:0] PGEN_ACTIVE_BASE = 16'h1000;
  localparam int unsigned PGEN_SLOT_LSB = 8;
  localparam int unsigned PGEN_LANE_LSB = 5;
  localparam int unsigned PGEN_FIELD_SEL_W = 3;

  typedef enum logic [PGEN_FIELD_SEL_W-1:0] {
    FIELD_LANE_CONTROL = 3'd0,
    FIELD_INTERVAL     = 3'd1,
    FIELD_LENGTH       = 3'd2,
    FIELD_DST_MAC_LO   = 3'd3,
    FIELD_DST_MAC_HI   = 3'd4,
    FIELD_SRC_MAC_LO   = 3'd5,
    FIELD_SRC_MAC_HI   = 3'd6
  } gsb_pgen_field_e;

endpackage
