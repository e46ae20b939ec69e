// ============================================================================
// gsb_cls_pkg.sv : classifier rule key, rule and profile types
// ============================================================================

package gsb_cls_pkg;

  import gsb_pkg::*;

  // --------------------------------------------------------------------------
  // Field widths
  // --------------------------------------------------------------------------

  localparam int unsigned VLAN_ID_W = 12;
  localparam int unsigned ETHERTYPE_W = 16;
  localparam int unsigned IP_PROTO_W = 8;
  localparam int unsigned IP_ADDR_W = 32;
  localparam int unsigned L4_PORT_W = 16;
  localparam int unsigned L3_TYPE_W = 2;
  localparam int unsigned OFFSET_W = 8;  // header offsets inside the window
  localparam int unsigned START_W = 9;  // payload offset plus field offset
  localparam int unsigned FIELD_BYTES = 8;
  localparam int unsigned RULES_PER_LEAF = 16;  // first level of the priority tree
  localparam int unsigned LEAF_IDX_W = 4;
  localparam int unsigned FCS_BYTES = 4;

  // Fixed header positions
  localparam int unsigned ETH_TYPE_POS = 12;
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned IPV4_MIN_IHL = 5;
  localparam int unsigned IPV6_HDR_BYTES = 40;
  localparam int unsigned UDP_HDR_BYTES = 8;
  localparam int unsigned TCP_MIN_DOFF = 5;
  localparam int unsigned IP_HDR_SPAN = 40;  // header bytes the L3 stage reads

  // Probe header bytes (untagged probe frames)
  localparam int unsigned PROBE_STREAM_POS = 14;
  localparam int unsigned PROBE_FLAGS_POS = 15;
  localparam int unsigned PROBE_SEQ_POS = 16;
  localparam int unsigned PROBE_TX_POS = 20;
  localparam int unsigned PROBE_TX_NS_W = 48;

  typedef enum logic [L3_TYPE_W-1:0] {
    L3_NONE = 2'd0,
    L3_IPV4 = 2'd1,
    L3_IPV6 = 2'd2
  } cls_l3_type_e;

  // --------------------------------------------------------------------------
  // Rule key, 160 bits, laid out as the rule value and mask words
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [1:0]             spare_top;
    logic                   inner_present;
    logic [VLAN_ID_W-1:0]   inner_vid;
    logic                   outer_present;
    logic [VLAN_ID_W-1:0]   outer_vid;
    logic                   spare_port;
    logic [PORT_W-1:0]      port;
    logic [4:0]             spare_mid;
    logic                   l4_present;
    cls_l3_type_e           l3_type;
    logic [IP_PROTO_W-1:0]  protocol;
    logic [ETHERTYPE_W-1:0] ethertype;
    logic [L4_PORT_W-1:0]   dst_port;
    logic [L4_PORT_W-1:0]   src_port;
    logic [IP_ADDR_W-1:0]   dst_addr;
    logic [IP_ADDR_W-1:0]   src_addr;
  } cls_rule_key_t;

  typedef struct packed {
    gsb_role_e            role;
    logic [GROUP_W-1:0]   group;
    logic [PROFILE_W-1:0] profile;
  } cls_result_t;

  typedef struct packed {
    logic [FIELD_OFFSET_W-1:0] offset;
    logic [FIELD_SIZE_W-1:0]   size;
    logic [KEY_W-1:0]          mask;
  } cls_field_t;

  typedef cls_field_t [FIELDS_PER_PROF-1:0] cls_profile_t;

  // Frame fields carried alongside the window through the pipeline
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    gsb_ts_t           ts;
    logic [GEN_W-1:0]  gen;
    logic              ended;
    logic [LEN_W-1:0]  length;
    gsb_probe_hdr_t    probe;
  } cls_meta_t;

  // --------------------------------------------------------------------------
  // Register offsets inside BLK_CLASSIFY
  // --------------------------------------------------------------------------

  localparam logic [15:0] CLS_REG_CONTROL = 16'h0000;
  localparam logic [15:0] CLS_REG_STATUS = 16'h0004;
  localparam logic [15:0] CLS_REG_SIZES = 16'h0008;
  localparam logic [15:0] CLS_REG_COUNT_BASE = 16'h0010;
  localparam int unsigned CLS_NUM_COUNTERS = 8;
  localparam logic [15:0] CLS_RULE_BASE = 16'h8000;
  localparam logic [15:0] CLS_PROFILE_BASE = 16'hC000;
  localparam int unsigned CLS_RULE_WORDS = RULE_KEY_W / REG_DATA_W;
  localparam int unsigned CLS_RULE_RESULT_WORD = 2 * CLS_RULE_WORDS;
  localparam int unsigned CLS_RULE_VALID_BIT = 31;
  localparam int unsigned CLS_STATUS_COUNT_LSB = 4;

  // Commit barriers queued at once (the control unit allows three)
  localparam int unsigned CLS_BARRIER_DEPTH = 4;
  localparam int unsigned CLS_BARRIER_CNT_W = $clog2(CLS_BARRIER_DEPTH + 1);

  typedef enum int unsigned {
    CNT_TICK    = 0,
    CNT_ORDER   = 1,
    CNT_PROBE   = 2,
    CNT_IGNORE  = 3,
    CNT_MISS    = 4,
    CNT_DEMOTE  = 5,
    CNT_STALE   = 6,
    CNT_BARRIER = 7
  } cls_counter_e;

  // --------------------------------------------------------------------------
  // Key hash
  // --------------------------------------------------------------------------

  function automatic logic [KEY_W-1:0] cls_rotl(logic [KEY_W-1:0] x, int unsigned n);
    return (x << n) | (x >> (KEY_W - n));
  endfunction

  function automatic logic [KEY_W-1:0] cls_combine(logic [FIELDS_PER_PROF-1:0][KEY_W-1:0] value);
    return value[0] ^ cls_rotl(value[1], 16) ^ cls_rotl(value[2], 32) ^ cls_rotl(value[3], 48);
  endfunction

  function automatic logic [KEY_W-1:0] cls_round_a(logic [KEY_W-1:0] x);
    logic [KEY_W-1:0] y;
    y = x ^ cls_rotl(x, 45) ^ cls_rotl(x, 24);
    y = y ^ (y >> 22);
    y = y ^ (y << 19);
    return y;
  endfunction

  function automatic logic [KEY_W-1:0] cls_round_b(logic [KEY_W-1:0] x);
    logic [KEY_W-1:0] y;
    y = x ^ cls_rotl(x, 29) ^ cls_rotl(x, 37);
    y = y ^ (y >> 12);
    y = y ^ (y << 10);
    return y;
  endfunction

endpackage
