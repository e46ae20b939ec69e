// ============================================================================
// gsb_regs_pkg.sv : register offsets and fields
// ============================================================================

package gsb_regs_pkg;

  // --------------------------------------------------------------------------
  // Register blocks
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_BLK_CONTROL = 32'h00000;
  localparam logic [31:0] GSB_BLK_TIME = 32'h10000;
  localparam logic [31:0] GSB_BLK_PORT = 32'h20000;
  localparam logic [31:0] GSB_BLK_CLASSIFY = 32'h30000;
  localparam logic [31:0] GSB_BLK_CORR = 32'h40000;
  localparam logic [31:0] GSB_BLK_ROUTER = 32'h50000;
  localparam logic [31:0] GSB_BLK_HIST = 32'h60000;
  localparam logic [31:0] GSB_BLK_HIST_BINS = 32'h80000;
  localparam logic [31:0] GSB_SHADOW = 32'h08000;
  localparam logic [31:0] GSB_BLK_PROBE_GEN = 32'h70000;
  localparam logic [31:0] GSB_BLK_HIST_BIN2 = 32'h90000;
  localparam logic [31:0] GSB_BLK_PROBE_CHK = 32'hA0000;
  localparam logic [31:0] GSB_BLK_DMA = 32'hB0000;

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_CTRL_ID = 32'h000;
  localparam logic [31:0] GSB_CTRL_ID_VALUE = 32'h47534258;
  localparam logic [31:0] GSB_CTRL_VERSION = 32'h004;
  localparam logic [31:0] GSB_CTRL_CONFIG0 = 32'h008;
  localparam logic [31:0] GSB_CTRL_CONFIG1 = 32'h00C;
  localparam logic [31:0] GSB_CTRL_COMMIT = 32'h010;
  localparam logic [31:0] GSB_CTRL_COMMIT_REQUEST = (32'd1 << 0);
  localparam logic [31:0] GSB_CTRL_COMMIT_STATUS = 32'h014;
  localparam logic [31:0] GSB_CTRL_COMMIT_PENDING = (32'd1 << 0);
  localparam logic [31:0] GSB_CTRL_COMMIT_HELD_SLOT = (32'd1 << 1);
  localparam logic [31:0] GSB_CTRL_COMMIT_HELD_SCAN = (32'd1 << 2);
  localparam logic [31:0] GSB_CTRL_COMMIT_BARRIER = (32'd1 << 3);
  localparam logic [31:0] GSB_CTRL_COMMIT_MAP_DIRTY = (32'd1 << 4);
  localparam logic [31:0] GSB_CTRL_GENERATION = 32'h018;
  function automatic logic [31:0] GSB_CTRL_GEN_CURRENT(input logic [31:0] v);
    return ((v) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_CTRL_GEN_LIVE_FLOOR(input logic [31:0] v);
    return (((v) >> 8) & 32'hFF);
  endfunction
  localparam logic [31:0] GSB_CTRL_COMMIT_LATENCY = 32'h01C;
  localparam logic [31:0] GSB_CTRL_COMMIT_LATENCY_MAX = 32'h020;
  localparam logic [31:0] GSB_CTRL_CONTROL = 32'h024;
  localparam logic [31:0] GSB_CTRL_CONTROL_CLEAR = (32'd1 << 0);
  localparam logic [31:0] GSB_CTRL_COMMIT_COUNT = 32'h028;
  localparam logic [31:0] GSB_CTRL_IRQ_STATUS = 32'h02C;
  localparam logic [31:0] GSB_CTRL_IRQ_ENABLE = 32'h030;
  localparam logic [31:0] GSB_IRQ_ERROR = (32'd1 << 0);
  localparam logic [31:0] GSB_IRQ_TABLE_FULL = (32'd1 << 1);
  localparam logic [31:0] GSB_IRQ_TIME_EVENT = (32'd1 << 2);
  localparam logic [31:0] GSB_IRQ_LOCK_CHANGE = (32'd1 << 3);
  localparam logic [31:0] GSB_IRQ_QUANTILE_READY = (32'd1 << 4);
  localparam logic [31:0] GSB_IRQ_HIST_SWAP = (32'd1 << 5);
  localparam logic [31:0] GSB_IRQ_COMMIT_DONE = (32'd1 << 6);
  localparam logic [31:0] GSB_IRQ_PROBE_EVENT = (32'd1 << 7);
  localparam logic [31:0] GSB_IRQ_DMA_RING = (32'd1 << 8);
  localparam logic [31:0] GSB_CTRL_ERROR_STATUS = 32'h034;
  localparam logic [31:0] GSB_ERR_DECODE = (32'd1 << 0);
  localparam logic [31:0] GSB_ERR_UNIT_ERROR = (32'd1 << 1);
  localparam logic [31:0] GSB_ERR_TIMEOUT = (32'd1 << 2);
  localparam logic [31:0] GSB_ERR_COMMIT_OVERRUN = (32'd1 << 3);
  localparam logic [31:0] GSB_CTRL_SCRATCH = 32'h038;
  function automatic logic [31:0] GSB_CTRL_VERSION_MAJOR(input logic [31:0] v);
    return (((v) >> 16) & 32'hFFFF);
  endfunction
  function automatic logic [31:0] GSB_CTRL_VERSION_MINOR(input logic [31:0] v);
    return ((v) & 32'hFFFF);
  endfunction
  function automatic logic [31:0] GSB_CTRL_CONFIG0_NUM_PORTS(input logic [31:0] v);
    return ((v) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_CTRL_CONFIG0_NUM_GROUPS(input logic [31:0] v);
    return (((v) >> 8) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_CTRL_CONFIG0_NUM_HISTS(input logic [31:0] v);
    return (((v) >> 16) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_CTRL_CONFIG0_TABLE_BANKS(input logic [31:0] v);
    return (((v) >> 24) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_CTRL_CONFIG1_NUM_RULES(input logic [31:0] v);
    return ((v) & 32'hFFFF);
  endfunction
  function automatic logic [31:0] GSB_CTRL_CONFIG1_BUCKETS_PER_HALF(input logic [31:0] v);
    return (((v) >> 16) & 32'hFFFF);
  endfunction
  function automatic logic [31:0] GSB_CTRL_COMMIT_BARRIERS(input logic [31:0] v);
    return (((v) >> 5) & 32'd3);
  endfunction
  function automatic logic [31:0] GSB_CTRL_COMMIT_LATENCY_VALUE(input logic [31:0] v);
    return ((v) & 32'hFFFF);
  endfunction

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_TIME_CTRL = 32'h000;
  localparam logic [31:0] GSB_TIME_STATUS = 32'h004;
  localparam logic [31:0] GSB_TIME_EVENT = 32'h008;
  localparam logic [31:0] GSB_TIME_U_NS_LO = 32'h010;
  localparam logic [31:0] GSB_TIME_U_NS_HI = 32'h014;
  localparam logic [31:0] GSB_TIME_U_FRAC = 32'h018;
  localparam logic [31:0] GSB_TIME_W_NS_LO = 32'h020;
  localparam logic [31:0] GSB_TIME_W_NS_HI = 32'h024;
  localparam logic [31:0] GSB_TIME_W_FRAC = 32'h028;
  localparam logic [31:0] GSB_TIME_SNAP_EPOCH = 32'h02C;
  localparam logic [31:0] GSB_TIME_INCR_LO = 32'h030;
  localparam logic [31:0] GSB_TIME_INCR_HI = 32'h034;
  localparam logic [31:0] GSB_TIME_RATE_INCR_LO = 32'h040;
  localparam logic [31:0] GSB_TIME_RATE_INCR_HI = 32'h044;
  localparam logic [31:0] GSB_TIME_RATE_TIME_LO = 32'h048;
  localparam logic [31:0] GSB_TIME_RATE_TIME_HI = 32'h04C;
  localparam logic [31:0] GSB_TIME_RATE_ARM = 32'h050;
  localparam logic [31:0] GSB_TIME_STEP_DELTA_FRAC = 32'h060;
  localparam logic [31:0] GSB_TIME_STEP_DELTA_LO = 32'h064;
  localparam logic [31:0] GSB_TIME_STEP_DELTA_HI = 32'h068;
  localparam logic [31:0] GSB_TIME_STEP_TIME_LO = 32'h06C;
  localparam logic [31:0] GSB_TIME_STEP_TIME_HI = 32'h070;
  localparam logic [31:0] GSB_TIME_STEP_ARM = 32'h074;
  function automatic logic [31:0] GSB_TIME_OFFSET_FRAC(input logic [31:0] e);
    return (32'h080 + 32'h10 * (e));
  endfunction
  function automatic logic [31:0] GSB_TIME_OFFSET_LO(input logic [31:0] e);
    return (32'h084 + 32'h10 * (e));
  endfunction
  function automatic logic [31:0] GSB_TIME_OFFSET_HI(input logic [31:0] e);
    return (32'h088 + 32'h10 * (e));
  endfunction
  localparam logic [31:0] GSB_TIME_PPS_WIDTH = 32'h0C0;
  localparam logic [31:0] GSB_TIME_CAP_U_NS_LO = 32'h0D0;
  localparam logic [31:0] GSB_TIME_CAP_U_NS_HI = 32'h0D4;
  localparam logic [31:0] GSB_TIME_CAP_U_FRAC = 32'h0D8;
  localparam logic [31:0] GSB_TIME_CAP_EPOCH = 32'h0DC;
  localparam logic [31:0] GSB_TIME_CAP_W_NS_LO = 32'h0E0;
  localparam logic [31:0] GSB_TIME_CAP_W_NS_HI = 32'h0E4;
  localparam logic [31:0] GSB_TIME_CAP_W_FRAC = 32'h0E8;
  localparam logic [31:0] GSB_TIME_CAP_COUNT = 32'h0EC;
  localparam logic [31:0] GSB_TIME_CTRL_PPS_OUT_EN = (32'd1 << 0);
  localparam logic [31:0] GSB_TIME_CTRL_PPS_IN_EN = (32'd1 << 1);
  localparam logic [31:0] GSB_TIME_CTRL_CLEAR = (32'd1 << 8);
  localparam logic [31:0] GSB_TIME_STATUS_RATE_ARMED = (32'd1 << 0);
  localparam logic [31:0] GSB_TIME_STATUS_STEP_ARMED = (32'd1 << 1);
  function automatic logic [31:0] GSB_TIME_STATUS_EPOCH(input logic [31:0] v);
    return (((v) >> 2) & 32'd3);
  endfunction
  localparam logic [31:0] GSB_TIME_STATUS_PPS_SEARCH = (32'd1 << 4);
  localparam logic [31:0] GSB_TIME_EVENT_PPS_CAPTURED = (32'd1 << 0);
  localparam logic [31:0] GSB_TIME_EVENT_RATE_APPLIED = (32'd1 << 1);
  localparam logic [31:0] GSB_TIME_EVENT_STEP_APPLIED = (32'd1 << 2);
  localparam logic [31:0] GSB_TIME_EVENT_PPS_OUT = (32'd1 << 3);
  localparam logic [31:0] GSB_TIME_ARM = (32'd1 << 0);
  localparam logic [31:0] GSB_TIME_INCR_NOMINAL_LO = 32'h55555555;
  localparam logic [31:0] GSB_TIME_INCR_NOMINAL_HI = 32'h215;

  // --------------------------------------------------------------------------
  // Ports, relative to GSB_PORT_BASE(p)
  // --------------------------------------------------------------------------

  function automatic logic [31:0] GSB_PORT_BASE(input logic [31:0] p);
    return (GSB_BLK_PORT + 32'h400 * (p));
  endfunction
  localparam logic [31:0] GSB_PORT_CONTROL = 32'h000;
  localparam logic [31:0] GSB_PORT_CONTROL_RX_ENABLE = (32'd1 << 0);
  localparam logic [31:0] GSB_PORT_CONTROL_TX_ENABLE = (32'd1 << 1);
  localparam logic [31:0] GSB_PORT_CONTROL_CLEAR = (32'd1 << 8);
  localparam logic [31:0] GSB_PORT_STATUS = 32'h004;
  localparam logic [31:0] GSB_PORT_STATUS_LOCKED = (32'd1 << 0);
  localparam logic [31:0] GSB_PORT_STATUS_IN_RESET = (32'd1 << 1);
  localparam logic [31:0] GSB_PORT_STATUS_SYNCED = (32'd1 << 2);
  localparam logic [31:0] GSB_PORT_MAX_LENGTH = 32'h008;
  localparam logic [31:0] GSB_PORT_PROBE_ETHERTYPE = 32'h00C;
  localparam logic [31:0] GSB_PORT_FRAMES_LO = 32'h040;
  localparam logic [31:0] GSB_PORT_FRAMES_HI = 32'h044;
  localparam logic [31:0] GSB_PORT_GOOD_FRAMES_LO = 32'h048;
  localparam logic [31:0] GSB_PORT_GOOD_FRAMES_HI = 32'h04C;
  localparam logic [31:0] GSB_PORT_BYTES_LO = 32'h050;
  localparam logic [31:0] GSB_PORT_BYTES_HI = 32'h054;
  localparam logic [31:0] GSB_PORT_FCS_ERRORS = 32'h058;
  localparam logic [31:0] GSB_PORT_RUNTS = 32'h05C;
  localparam logic [31:0] GSB_PORT_OVERSIZE = 32'h060;
  localparam logic [31:0] GSB_PORT_CODE_ERRORS = 32'h064;
  localparam logic [31:0] GSB_PORT_PREAMBLE_ERRORS = 32'h068;
  localparam logic [31:0] GSB_PORT_GAP_ERRORS = 32'h06C;
  localparam logic [31:0] GSB_PORT_INGRESS_OVERRUNS = 32'h070;
  localparam logic [31:0] GSB_PORT_INGRESS_TRUNCATED = 32'h074;
  localparam logic [31:0] GSB_PORT_RECORD_PEAK = 32'h078;

  // --------------------------------------------------------------------------
  // Classifier
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_CLS_CONTROL = 32'h0000;
  localparam logic [31:0] GSB_CLS_STATUS = 32'h0004;
  localparam logic [31:0] GSB_CLS_SIZES = 32'h0008;
  localparam logic [31:0] GSB_CLS_TICK_COUNT = 32'h0010;
  localparam logic [31:0] GSB_CLS_ORDER_COUNT = 32'h0014;
  localparam logic [31:0] GSB_CLS_PROBE_COUNT = 32'h0018;
  localparam logic [31:0] GSB_CLS_IGNORE_COUNT = 32'h001C;
  localparam logic [31:0] GSB_CLS_MISS_COUNT = 32'h0020;
  localparam logic [31:0] GSB_CLS_DEMOTE_COUNT = 32'h0024;
  localparam logic [31:0] GSB_CLS_STALE_MARKER_COUNT = 32'h0028;
  localparam logic [31:0] GSB_CLS_BARRIER_COUNT = 32'h002C;
  function automatic logic [31:0] GSB_CLS_RULE_VALUE(input logic [31:0] r, input logic [31:0] w);
    return (32'h8000 + 32'h40 * (r) + 32'd4 * (w));
  endfunction
  function automatic logic [31:0] GSB_CLS_RULE_MASK(input logic [31:0] r, input logic [31:0] w);
    return (32'h8014 + 32'h40 * (r) + 32'd4 * (w));
  endfunction
  function automatic logic [31:0] GSB_CLS_RULE_RESULT(input logic [31:0] r);
    return (32'h8028 + 32'h40 * (r));
  endfunction
  function automatic logic [31:0] GSB_CLS_RESULT(input logic [31:0] role, input logic [31:0] group,
                                                 input logic [31:0] profile);
    return ((32'(role) & 32'd3) | ((32'(group) & 32'd15) << 4) |     ((32'(profile) & 32'd15) << 8) | (32'd1 << 31));
  endfunction
  localparam logic [31:0] GSB_ROLE_IGNORE = 32'd0;
  localparam logic [31:0] GSB_ROLE_TICK = 32'd1;
  localparam logic [31:0] GSB_ROLE_ORDER = 32'd2;
  localparam logic [31:0] GSB_ROLE_PROBE = 32'd3;
  function automatic logic [31:0] GSB_CLS_PROFILE_FIELD(input logic [31:0] p, input logic [31:0] f);
    return (32'hC000 + 32'h40 * (p) + 32'h10 * (f));
  endfunction
  function automatic logic [31:0] GSB_CLS_PROFILE_MASK_LO(input logic [31:0] p,
                                                          input logic [31:0] f);
    return (32'hC004 + 32'h40 * (p) + 32'h10 * (f));
  endfunction
  function automatic logic [31:0] GSB_CLS_PROFILE_MASK_HI(input logic [31:0] p,
                                                          input logic [31:0] f);
    return (32'hC008 + 32'h40 * (p) + 32'h10 * (f));
  endfunction
  function automatic logic [31:0] GSB_CLS_FIELD(input logic [31:0] offset, input logic [31:0] size);
    return ((32'(offset) & 32'h7F) | ((32'(size) & 32'd15) << 8));
  endfunction
  localparam logic [31:0] GSB_CLS_CONTROL_CLEAR = (32'd1 << 0);
  localparam logic [31:0] GSB_CLS_STATUS_BARRIER_PENDING = (32'd1 << 0);
  function automatic logic [31:0] GSB_CLS_STATUS_BARRIERS(input logic [31:0] v);
    return (((v) >> 4) & 32'd7);
  endfunction
  function automatic logic [31:0] GSB_CLS_STATUS_ARRIVED(input logic [31:0] v);
    return (((v) >> 8) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_CLS_STATUS_BARRIER_GEN(input logic [31:0] v);
    return (((v) >> 16) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_CLS_STATUS_ACTIVE_GEN(input logic [31:0] v);
    return (((v) >> 24) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_CLS_SIZES_NUM_RULES(input logic [31:0] v);
    return ((v) & 32'hFFFF);
  endfunction
  function automatic logic [31:0] GSB_CLS_SIZES_NUM_PROFILES(input logic [31:0] v);
    return (((v) >> 16) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_CLS_SIZES_NUM_PORTS(input logic [31:0] v);
    return (((v) >> 24) & 32'hF);
  endfunction

  // --------------------------------------------------------------------------
  // Correlator
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_CORR_CONTROL = 32'h0000;
  localparam logic [31:0] GSB_CORR_STATUS = 32'h0004;
  localparam logic [31:0] GSB_CORR_UNMATCHED = 32'h0010;
  localparam logic [31:0] GSB_CORR_EXPIRED = 32'h0014;
  localparam logic [31:0] GSB_CORR_TABLE_FULL = 32'h0018;
  localparam logic [31:0] GSB_CORR_DUPLICATES = 32'h001C;
  localparam logic [31:0] GSB_CORR_REPEATS = 32'h0020;
  localparam logic [31:0] GSB_CORR_RETRACTS = 32'h0024;
  localparam logic [31:0] GSB_CORR_STALE_PENDING = 32'h0028;
  localparam logic [31:0] GSB_CORR_WAITS = 32'h002C;
  localparam logic [31:0] GSB_CORR_SAMPLES_LO = 32'h0030;
  localparam logic [31:0] GSB_CORR_SAMPLES_HI = 32'h0034;
  localparam logic [31:0] GSB_CORR_CYCLES_LO = 32'h0038;
  localparam logic [31:0] GSB_CORR_CYCLES_HI = 32'h003C;
  function automatic logic [31:0] GSB_CORR_STASH_PEAK(input logic [31:0] b);
    return (32'h0040 + 32'd4 * (b));
  endfunction
  function automatic logic [31:0] GSB_CORR_BANK_OPS_LO(input logic [31:0] b);
    return (32'h0060 + 32'd8 * (b));
  endfunction
  function automatic logic [31:0] GSB_CORR_BANK_OPS_HI(input logic [31:0] b);
    return (32'h0064 + 32'd8 * (b));
  endfunction
  function automatic logic [31:0] GSB_CORR_GROUP_ACTIVE(input logic [31:0] n, input logic [31:0] g);
    return (32'h1000 + 32'h40 * (n) + 32'd4 * (g));
  endfunction
  function automatic logic [31:0] GSB_CORR_GROUP(input logic [31:0] g);
    return (32'h8000 + 32'd4 * (g));
  endfunction
  function automatic logic [31:0] GSB_CORR_GROUP_AGE(input logic [31:0] limit64);
    return (32'(limit64) & 32'h7FFF);
  endfunction
  localparam logic [31:0] GSB_CORR_GROUP_ALL_MATCH = (32'd1 << 16);
  localparam logic [31:0] GSB_CORR_GROUP_RESTART = (32'd1 << 17);
  localparam logic [31:0] GSB_CORR_CONTROL_CLEAR = (32'd1 << 0);
  localparam logic [31:0] GSB_CORR_STATUS_IDLE = (32'd1 << 0);
  localparam logic [31:0] GSB_CORR_STATUS_READY = (32'd1 << 1);
  function automatic logic [31:0] GSB_CORR_STASH_PEAK_VALUE(input logic [31:0] v);
    return ((v) & 32'h1F);
  endfunction
  function automatic logic [31:0] GSB_CORR_GROUP_FVG(input logic [31:0] v);
    return (((v) >> 24) & 32'hFF);
  endfunction

  // --------------------------------------------------------------------------
  // Sample router
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_ROUTER_CONTROL = 32'h0000;
  localparam logic [31:0] GSB_ROUTER_CONTROL_CLEAR = (32'd1 << 0);
  localparam logic [31:0] GSB_ROUTER_CONTROL_SWAP = (32'd1 << 1);
  localparam logic [31:0] GSB_ROUTER_STATUS = 32'h0004;
  localparam logic [31:0] GSB_ROUTER_INTERVAL_PERIOD = 32'h0008;
  localparam logic [31:0] GSB_ROUTER_SAMPLES = 32'h0010;
  localparam logic [31:0] GSB_ROUTER_HIST_SAMPLES = 32'h0014;
  localparam logic [31:0] GSB_ROUTER_DMA_SAMPLES = 32'h0018;
  localparam logic [31:0] GSB_ROUTER_BELOW_THRESHOLD = 32'h001C;
  localparam logic [31:0] GSB_ROUTER_UNMAPPED = 32'h0020;
  localparam logic [31:0] GSB_ROUTER_SWAPS = 32'h0024;
  localparam logic [31:0] GSB_ROUTER_SWAP_CONFLICTS = 32'h0028;
  function automatic logic [31:0] GSB_ROUTER_MAP_ACTIVE(input logic [31:0] n, input logic [31:0] s);
    return (32'h1000 + 32'h100 * (n) + 32'd4 * (s));
  endfunction
  function automatic logic [31:0] GSB_ROUTER_THRESHOLD_ACTIVE(input logic [31:0] n,
                                                              input logic [31:0] r);
    return (32'h1080 + 32'h100 * (n) + 32'd4 * (r));
  endfunction
  function automatic logic [31:0] GSB_ROUTER_MAP(input logic [31:0] s);
    return (32'h8000 + 32'd4 * (s));
  endfunction
  function automatic logic [31:0] GSB_ROUTER_MAP_HIST(input logic [31:0] h);
    return ((32'(h) & 32'd31) | (32'd1 << 8));
  endfunction
  function automatic logic [31:0] GSB_ROUTER_MAP_RING(input logic [31:0] r);
    return (((32'(r) & 32'd3) << 16) | (32'd1 << 24));
  endfunction
  function automatic logic [31:0] GSB_ROUTER_THRESHOLD(input logic [31:0] r);
    return (32'h8080 + 32'd4 * (r));
  endfunction
  localparam logic [31:0] GSB_ROUTER_STATUS_ACTIVE_BANK = (32'd1 << 0);
  localparam logic [31:0] GSB_ROUTER_STATUS_SWAP_PENDING = (32'd1 << 1);
  localparam logic [31:0] GSB_ROUTER_STATUS_SPLIT_ACTIVE = (32'd1 << 2);
  function automatic logic [31:0] GSB_ROUTER_STATUS_SPLIT_GEN(input logic [31:0] v);
    return (((v) >> 8) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_ROUTER_STATUS_INTERVAL(input logic [31:0] v);
    return (((v) >> 16) & 32'hFFFF);
  endfunction

  // --------------------------------------------------------------------------
  // Histogram engine
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_HIST_STATUS = 32'h0000;
  localparam logic [31:0] GSB_HIST_BANK0_INTERVAL = 32'h0004;
  localparam logic [31:0] GSB_HIST_BANK1_INTERVAL = 32'h0008;
  localparam logic [31:0] GSB_HIST_FROZEN_INTERVAL = 32'h000C;
  function automatic logic [31:0] GSB_HIST_QUANTILE_RESULT(input logic [31:0] h,
                                                           input logic [31:0] k);
    return (32'h0400 + 32'd4 * (32'd4 * (h) + (k)));
  endfunction
  localparam logic [31:0] GSB_HIST_QUANTILE_VALID = (32'd1 << 31);
  function automatic logic [31:0] GSB_HIST_STAT_COUNT_LO(input logic [31:0] h);
    return (32'h1000 + 32'h40 * (h));
  endfunction
  function automatic logic [31:0] GSB_HIST_STAT_COUNT_HI(input logic [31:0] h);
    return (32'h1004 + 32'h40 * (h));
  endfunction
  function automatic logic [31:0] GSB_HIST_STAT_MIN(input logic [31:0] h);
    return (32'h1008 + 32'h40 * (h));
  endfunction
  function automatic logic [31:0] GSB_HIST_STAT_MAX(input logic [31:0] h);
    return (32'h100C + 32'h40 * (h));
  endfunction
  function automatic logic [31:0] GSB_HIST_STAT_SUM_LO(input logic [31:0] h);
    return (32'h1010 + 32'h40 * (h));
  endfunction
  function automatic logic [31:0] GSB_HIST_STAT_SUM_HI(input logic [31:0] h);
    return (32'h1014 + 32'h40 * (h));
  endfunction
  function automatic logic [31:0] GSB_HIST_STAT_SUMSQ(input logic [31:0] h, input logic [31:0] i);
    return (32'h1018 + 32'h40 * (h) + 32'd4 * (i));
  endfunction
  function automatic logic [31:0] GSB_HIST_MAP_CONFIG(input logic [31:0] h);
    return (32'h8000 + 32'd8 * (h));
  endfunction
  localparam logic [31:0] GSB_HIST_MAP_LINEAR = (32'd1 << 0);
  function automatic logic [31:0] GSB_HIST_MAP_SHIFT(input logic [31:0] s);
    return ((32'(s) & 32'd31) << 8);
  endfunction
  function automatic logic [31:0] GSB_HIST_MAP_OFFSET(input logic [31:0] h);
    return (32'h8004 + 32'd8 * (h));
  endfunction
  function automatic logic [31:0] GSB_HIST_QUANTILE_FRACTION(input logic [31:0] k);
    return (32'h8400 + 32'd4 * (k));
  endfunction
  function automatic logic [31:0] GSB_HIST_BIN_LO(input logic [31:0] h, input logic [31:0] b);
    return (GSB_BLK_HIST_BINS + 32'd8 * (32'd512 * (h) + (b)));
  endfunction
  function automatic logic [31:0] GSB_HIST_BIN_HI(input logic [31:0] h, input logic [31:0] b);
    return (GSB_HIST_BIN_LO(h, b) + 32'd4);
  endfunction
  localparam logic [31:0] GSB_HIST_STATUS_ACTIVE_BANK = (32'd1 << 0);
  localparam logic [31:0] GSB_HIST_STATUS_FROZEN_VALID = (32'd1 << 1);
  localparam logic [31:0] GSB_HIST_STATUS_FROZEN_BANK = (32'd1 << 2);
  localparam logic [31:0] GSB_HIST_STATUS_SCAN_BUSY = (32'd1 << 3);
  localparam logic [31:0] GSB_HIST_STATUS_INIT_BUSY = (32'd1 << 4);
  localparam logic [31:0] GSB_HIST_STATUS_RESULT_VALID = (32'd1 << 5);
  function automatic logic [31:0] GSB_HIST_QUANTILE_BIN(input logic [31:0] v);
    return ((v) & 32'h1FF);
  endfunction
  function automatic logic [31:0] GSB_HIST_INTERVAL_VALUE(input logic [31:0] v);
    return ((v) & 32'hFFFF);
  endfunction

  // --------------------------------------------------------------------------
  // Port
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_PORT_MAX_LENGTH_MASK = 32'h3FFF;

  // --------------------------------------------------------------------------
  // Probe generator
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_PGEN_CONTROL = 32'h0000;
  localparam logic [31:0] GSB_PGEN_CONTROL_CLEAR = (32'd1 << 0);
  localparam logic [31:0] GSB_PGEN_STATUS = 32'h0004;
  function automatic logic [31:0] GSB_PGEN_STATUS_BUSY(input logic [31:0] v);
    return ((v) & 32'hFF);
  endfunction
  localparam logic [31:0] GSB_PGEN_ETHERTYPE = 32'h0008;
  function automatic logic [31:0] GSB_PGEN_FRAMES_LO(input logic [31:0] i);
    return (32'h0100 + 32'h10 * (i));
  endfunction
  function automatic logic [31:0] GSB_PGEN_FRAMES_HI(input logic [31:0] i);
    return (32'h0104 + 32'h10 * (i));
  endfunction
  function automatic logic [31:0] GSB_PGEN_ABANDONED(input logic [31:0] i);
    return (32'h0108 + 32'h10 * (i));
  endfunction
  function automatic logic [31:0] GSB_PGEN_SEQUENCE(input logic [31:0] i);
    return (32'h010C + 32'h10 * (i));
  endfunction
  function automatic logic [31:0] GSB_PGEN_LANE_ACTIVE(input logic [31:0] n, input logic [31:0] i);
    return (32'h1000 + 32'h100 * (n) + 32'h20 * (i));
  endfunction
  function automatic logic [31:0] GSB_PGEN_LANE(input logic [31:0] i);
    return (32'h8000 + 32'h20 * (i));
  endfunction
  localparam logic [31:0] GSB_PGEN_LANE_CONTROL = 32'h00;
  localparam logic [31:0] GSB_PGEN_LANE_ENABLE = (32'd1 << 0);
  function automatic logic [31:0] GSB_PGEN_LANE_PRBS(input logic [31:0] order);
    return ((32'(order) & 32'd3) << 4);
  endfunction
  function automatic logic [31:0] GSB_PGEN_LANE_STREAM(input logic [31:0] s);
    return ((32'(s) & 32'd7) << 8);
  endfunction
  localparam logic [31:0] GSB_PGEN_LANE_INTERVAL = 32'h04;
  localparam logic [31:0] GSB_PGEN_LANE_LENGTH = 32'h08;
  localparam logic [31:0] GSB_PGEN_LANE_DST_MAC_LO = 32'h0C;
  localparam logic [31:0] GSB_PGEN_LANE_DST_MAC_HI = 32'h10;
  localparam logic [31:0] GSB_PGEN_LANE_SRC_MAC_LO = 32'h14;
  localparam logic [31:0] GSB_PGEN_LANE_SRC_MAC_HI = 32'h18;

  // --------------------------------------------------------------------------
  // Probe checker
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_PCHK_CONTROL = 32'h0000;
  localparam logic [31:0] GSB_PCHK_CONTROL_CLEAR = (32'd1 << 0);
  function automatic logic [31:0] GSB_PCHK_CONTROL_RESTART(input logic [31:0] s);
    return (32'd1 << (8 + (s)));
  endfunction
  localparam logic [31:0] GSB_PCHK_STATUS = 32'h0004;
  function automatic logic [31:0] GSB_PCHK_STATUS_LOCKED(input logic [31:0] v);
    return ((v) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_PCHK_STATUS_STARTED(input logic [31:0] v);
    return (((v) >> 8) & 32'hFF);
  endfunction
  function automatic logic [31:0] GSB_PCHK_STATUS_STREAMS(input logic [31:0] v);
    return (((v) >> 16) & 32'hFF);
  endfunction
  localparam logic [31:0] GSB_PCHK_LOCK_RUN = 32'h0008;
  localparam logic [31:0] GSB_PCHK_LOCK_WINDOW = 32'h000C;
  localparam logic [31:0] GSB_PCHK_LOCK_THRESHOLD = 32'h0010;
  function automatic logic [31:0] GSB_PCHK_STREAM_COUNT_LO(input logic [31:0] s,
                                                           input logic [31:0] k);
    return (32'h0100 + 32'h40 * (s) + 32'd8 * (k));
  endfunction
  function automatic logic [31:0] GSB_PCHK_STREAM_COUNT_HI(input logic [31:0] s,
                                                           input logic [31:0] k);
    return (32'h0104 + 32'h40 * (s) + 32'd8 * (k));
  endfunction
  function automatic logic [31:0] GSB_PCHK_EXPECTED(input logic [31:0] s);
    return (32'h0138 + 32'h40 * (s));
  endfunction
  function automatic logic [31:0] GSB_PCHK_LANE_COUNT_LO(input logic [31:0] p,
                                                         input logic [31:0] k);
    return (32'h0400 + 32'h40 * (p) + 32'd8 * (k));
  endfunction
  function automatic logic [31:0] GSB_PCHK_LANE_COUNT_HI(input logic [31:0] p,
                                                         input logic [31:0] k);
    return (32'h0404 + 32'h40 * (p) + 32'd8 * (k));
  endfunction
  function automatic logic [31:0] GSB_PCHK_STREAM_ACTIVE(input logic [31:0] n,
                                                         input logic [31:0] s);
    return (32'h1000 + 32'h100 * (n) + 32'd4 * (s));
  endfunction
  function automatic logic [31:0] GSB_PCHK_STREAM(input logic [31:0] s);
    return (32'h8000 + 32'd4 * (s));
  endfunction
  localparam logic [31:0] GSB_PCHK_STREAM_ENABLE = (32'd1 << 0);
  function automatic logic [31:0] GSB_PCHK_STREAM_PORT(input logic [31:0] p);
    return ((32'(p) & 32'd7) << 4);
  endfunction
  function automatic logic [31:0] GSB_PCHK_STREAM_ORDER(input logic [31:0] order);
    return ((32'(order) & 32'd3) << 8);
  endfunction
  localparam logic [31:0] GSB_PCHK_RECEIVED = 32'd0;
  localparam logic [31:0] GSB_PCHK_LOST = 32'd1;
  localparam logic [31:0] GSB_PCHK_DUPLICATE = 32'd2;
  localparam logic [31:0] GSB_PCHK_REORDERED = 32'd3;
  localparam logic [31:0] GSB_PCHK_LATE = 32'd4;
  localparam logic [31:0] GSB_PCHK_BAD = 32'd5;
  localparam logic [31:0] GSB_PCHK_FLUSHED = 32'd6;
  localparam logic [31:0] GSB_PCHK_CHECKED_BITS = 32'd0;
  localparam logic [31:0] GSB_PCHK_ERROR_BITS = 32'd1;
  localparam logic [31:0] GSB_PCHK_UNLOCKED_BITS = 32'd2;
  localparam logic [31:0] GSB_PCHK_LOCK_GAINS = 32'd3;
  localparam logic [31:0] GSB_PCHK_LOCK_LOSSES = 32'd4;
  localparam logic [31:0] GSB_PCHK_FRAMES = 32'd5;
  localparam logic [31:0] GSB_PCHK_MISROUTED = 32'd6;
  localparam logic [31:0] GSB_PCHK_RESEEDS = 32'd7;

  // --------------------------------------------------------------------------
  // Record DMA
  // --------------------------------------------------------------------------

  localparam logic [31:0] GSB_DMA_CONTROL = 32'h000;
  localparam logic [31:0] GSB_DMA_CONTROL_CLEAR = (32'd1 << 0);
  localparam logic [31:0] GSB_DMA_STATUS = 32'h004;
  function automatic logic [31:0] GSB_DMA_STATUS_ENABLED(input logic [31:0] v);
    return ((v) & 32'hF);
  endfunction
  function automatic logic [31:0] GSB_DMA_STATUS_STOPPED(input logic [31:0] v);
    return (((v) >> 4) & 32'hF);
  endfunction
  function automatic logic [31:0] GSB_DMA_STATUS_BUSY(input logic [31:0] v);
    return (((v) >> 8) & 32'hF);
  endfunction
  function automatic logic [31:0] GSB_DMA_STATUS_OUTSTANDING(input logic [31:0] v);
    return (((v) >> 16) & 32'h3F);
  endfunction
  localparam logic [31:0] GSB_DMA_IRQ_STATUS = 32'h008;
  function automatic logic [31:0] GSB_DMA_IRQ_MODERATION(input logic [31:0] r);
    return (32'd1 << (r));
  endfunction
  function automatic logic [31:0] GSB_DMA_IRQ_ERROR(input logic [31:0] r);
    return (32'd1 << (4 + (r)));
  endfunction
  localparam logic [31:0] GSB_DMA_STRAY_RESPONSES = 32'h00C;
  function automatic logic [31:0] GSB_DMA_RING(input logic [31:0] r);
    return (32'h100 + 32'h100 * (r));
  endfunction
  localparam logic [31:0] GSB_DMA_RING_CONTROL = 32'h00;
  localparam logic [31:0] GSB_DMA_RING_ENABLE = (32'd1 << 0);
  localparam logic [31:0] GSB_DMA_RING_SIZE = 32'h04;
  localparam logic [31:0] GSB_DMA_RING_BASE_LO = 32'h08;
  localparam logic [31:0] GSB_DMA_RING_BASE_HI = 32'h0C;
  localparam logic [31:0] GSB_DMA_RING_WRITE_INDEX = 32'h10;
  localparam logic [31:0] GSB_DMA_RING_READ_INDEX = 32'h14;
  localparam logic [31:0] GSB_DMA_RING_FLUSH_TIMEOUT = 32'h18;
  localparam logic [31:0] GSB_DMA_RING_IRQ_COUNT = 32'h1C;
  localparam logic [31:0] GSB_DMA_RING_IRQ_TIMEOUT = 32'h20;
  localparam logic [31:0] GSB_DMA_RING_RECORD_NUMBER = 32'h24;
  localparam logic [31:0] GSB_DMA_RING_WRITTEN_LO = 32'h30;
  localparam logic [31:0] GSB_DMA_RING_WRITTEN_HI = 32'h34;
  localparam logic [31:0] GSB_DMA_RING_DROP_FULL = 32'h38;
  localparam logic [31:0] GSB_DMA_RING_DROP_STAGING = 32'h3C;
  localparam logic [31:0] GSB_DMA_RING_DROP_STOPPED = 32'h40;
  localparam logic [31:0] GSB_DMA_RING_ERRORS = 32'h44;

endpackage
