// ============================================================================
// reg_tables.svh : every register and field of the register tables
// ============================================================================

// Values are typed from the register tables of the specification, one line
// per register or field, and compared with the C header. Indexed registers are
// checked at their first and last index.

function automatic void check_tables();

  // --------------------------------------------------------------------------
  // Register blocks
  // --------------------------------------------------------------------------

  spec("GSB_BLK_CONTROL",   0, 0, 0, 32'h0_0000);
  spec("GSB_BLK_TIME",      0, 0, 0, 32'h1_0000);
  spec("GSB_BLK_PORT",      0, 0, 0, 32'h2_0000);
  spec("GSB_BLK_CLASSIFY",  0, 0, 0, 32'h3_0000);
  spec("GSB_BLK_CORR",      0, 0, 0, 32'h4_0000);
  spec("GSB_BLK_ROUTER",    0, 0, 0, 32'h5_0000);
  spec("GSB_BLK_HIST",      0, 0, 0, 32'h6_0000);
  spec("GSB_BLK_PROBE_GEN", 0, 0, 0, 32'h7_0000);
  spec("GSB_BLK_HIST_BINS", 0, 0, 0, 32'h8_0000);
  spec("GSB_BLK_HIST_BIN2", 0, 0, 0, 32'h9_0000);
  spec("GSB_BLK_PROBE_CHK", 0, 0, 0, 32'hA_0000);
  spec("GSB_BLK_DMA",       0, 0, 0, 32'hB_0000);
  spec("GSB_SHADOW",        0, 0, 0, 32'h0_8000);

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  spec("GSB_CTRL_ID",                 0, 0, 0, 32'h000);
  spec("GSB_CTRL_VERSION",            0, 0, 0, 32'h004);
  spec("GSB_CTRL_CONFIG0",            0, 0, 0, 32'h008);
  spec("GSB_CTRL_CONFIG1",            0, 0, 0, 32'h00C);
  spec("GSB_CTRL_COMMIT",             0, 0, 0, 32'h010);
  spec("GSB_CTRL_COMMIT_STATUS",      0, 0, 0, 32'h014);
  spec("GSB_CTRL_GENERATION",         0, 0, 0, 32'h018);
  spec("GSB_CTRL_COMMIT_LATENCY",     0, 0, 0, 32'h01C);
  spec("GSB_CTRL_COMMIT_LATENCY_MAX", 0, 0, 0, 32'h020);
  spec("GSB_CTRL_CONTROL",            0, 0, 0, 32'h024);
  spec("GSB_CTRL_COMMIT_COUNT",       0, 0, 0, 32'h028);
  spec("GSB_CTRL_IRQ_STATUS",         0, 0, 0, 32'h02C);
  spec("GSB_CTRL_IRQ_ENABLE",         0, 0, 0, 32'h030);
  spec("GSB_CTRL_ERROR_STATUS",       0, 0, 0, 32'h034);
  spec("GSB_CTRL_SCRATCH",            0, 0, 0, 32'h038);

  // Control fields
  spec("GSB_CTRL_ID_VALUE",         0, 0, 0, 32'h4753_4258);
  spec_read("GSB_CTRL_VERSION_MAJOR", 16, 16);
  spec_read("GSB_CTRL_VERSION_MINOR", 0, 16);
  spec_read("GSB_CTRL_CONFIG0_NUM_PORTS", 0, 8);
  spec_read("GSB_CTRL_CONFIG0_NUM_GROUPS", 8, 8);
  spec_read("GSB_CTRL_CONFIG0_NUM_HISTS", 16, 8);
  spec_read("GSB_CTRL_CONFIG0_TABLE_BANKS", 24, 8);
  spec_read("GSB_CTRL_CONFIG1_NUM_RULES", 0, 16);
  spec_read("GSB_CTRL_CONFIG1_BUCKETS_PER_HALF", 16, 16);
  spec("GSB_CTRL_COMMIT_REQUEST",   0, 0, 0, 32'h1);
  spec("GSB_CTRL_COMMIT_PENDING",   0, 0, 0, 32'h1);
  spec("GSB_CTRL_COMMIT_HELD_SLOT", 0, 0, 0, 32'h2);
  spec("GSB_CTRL_COMMIT_HELD_SCAN", 0, 0, 0, 32'h4);
  spec("GSB_CTRL_COMMIT_BARRIER",   0, 0, 0, 32'h8);
  spec("GSB_CTRL_COMMIT_MAP_DIRTY", 0, 0, 0, 32'h10);
  spec_read("GSB_CTRL_COMMIT_BARRIERS", 5, 2);
  spec_read("GSB_CTRL_GEN_CURRENT", 0, 8);
  spec_read("GSB_CTRL_GEN_LIVE_FLOOR", 8, 8);
  spec_read("GSB_CTRL_COMMIT_LATENCY_VALUE", 0, 16);
  spec("GSB_CTRL_CONTROL_CLEAR",    0, 0, 0, 32'h1);

  // Interrupt and error bits
  spec("GSB_IRQ_ERROR",          0, 0, 0, 32'h001);
  spec("GSB_IRQ_TABLE_FULL",     0, 0, 0, 32'h002);
  spec("GSB_IRQ_TIME_EVENT",     0, 0, 0, 32'h004);
  spec("GSB_IRQ_LOCK_CHANGE",    0, 0, 0, 32'h008);
  spec("GSB_IRQ_QUANTILE_READY", 0, 0, 0, 32'h010);
  spec("GSB_IRQ_HIST_SWAP",      0, 0, 0, 32'h020);
  spec("GSB_IRQ_COMMIT_DONE",    0, 0, 0, 32'h040);
  spec("GSB_IRQ_PROBE_EVENT",    0, 0, 0, 32'h080);
  spec("GSB_IRQ_DMA_RING",       0, 0, 0, 32'h100);
  spec("GSB_ERR_DECODE",         0, 0, 0, 32'h1);
  spec("GSB_ERR_UNIT_ERROR",     0, 0, 0, 32'h2);
  spec("GSB_ERR_TIMEOUT",        0, 0, 0, 32'h4);
  spec("GSB_ERR_COMMIT_OVERRUN", 0, 0, 0, 32'h8);

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------

  spec("GSB_TIME_CTRL",            0, 0, 0, 32'h000);
  spec("GSB_TIME_STATUS",          0, 0, 0, 32'h004);
  spec("GSB_TIME_EVENT",           0, 0, 0, 32'h008);
  spec("GSB_TIME_U_NS_LO",         0, 0, 0, 32'h010);
  spec("GSB_TIME_U_NS_HI",         0, 0, 0, 32'h014);
  spec("GSB_TIME_U_FRAC",          0, 0, 0, 32'h018);
  spec("GSB_TIME_W_NS_LO",         0, 0, 0, 32'h020);
  spec("GSB_TIME_W_NS_HI",         0, 0, 0, 32'h024);
  spec("GSB_TIME_W_FRAC",          0, 0, 0, 32'h028);
  spec("GSB_TIME_SNAP_EPOCH",      0, 0, 0, 32'h02C);
  spec("GSB_TIME_INCR_LO",         0, 0, 0, 32'h030);
  spec("GSB_TIME_INCR_HI",         0, 0, 0, 32'h034);
  spec("GSB_TIME_RATE_INCR_LO",    0, 0, 0, 32'h040);
  spec("GSB_TIME_RATE_INCR_HI",    0, 0, 0, 32'h044);
  spec("GSB_TIME_RATE_TIME_LO",    0, 0, 0, 32'h048);
  spec("GSB_TIME_RATE_TIME_HI",    0, 0, 0, 32'h04C);
  spec("GSB_TIME_RATE_ARM",        0, 0, 0, 32'h050);
  spec("GSB_TIME_STEP_DELTA_FRAC", 0, 0, 0, 32'h060);
  spec("GSB_TIME_STEP_DELTA_LO",   0, 0, 0, 32'h064);
  spec("GSB_TIME_STEP_DELTA_HI",   0, 0, 0, 32'h068);
  spec("GSB_TIME_STEP_TIME_LO",    0, 0, 0, 32'h06C);
  spec("GSB_TIME_STEP_TIME_HI",    0, 0, 0, 32'h070);
  spec("GSB_TIME_STEP_ARM",        0, 0, 0, 32'h074);
  spec("GSB_TIME_OFFSET_FRAC",     0, 0, 0, 32'h080);
  spec("GSB_TIME_OFFSET_FRAC",     3, 0, 0, 32'h0B0);
  spec("GSB_TIME_OFFSET_LO",       0, 0, 0, 32'h084);
  spec("GSB_TIME_OFFSET_LO",       3, 0, 0, 32'h0B4);
  spec("GSB_TIME_OFFSET_HI",       0, 0, 0, 32'h088);
  spec("GSB_TIME_OFFSET_HI",       3, 0, 0, 32'h0B8);
  spec("GSB_TIME_PPS_WIDTH",       0, 0, 0, 32'h0C0);
  spec("GSB_TIME_CAP_U_NS_LO",     0, 0, 0, 32'h0D0);
  spec("GSB_TIME_CAP_U_NS_HI",     0, 0, 0, 32'h0D4);
  spec("GSB_TIME_CAP_U_FRAC",      0, 0, 0, 32'h0D8);
  spec("GSB_TIME_CAP_EPOCH",       0, 0, 0, 32'h0DC);
  spec("GSB_TIME_CAP_W_NS_LO",     0, 0, 0, 32'h0E0);
  spec("GSB_TIME_CAP_W_NS_HI",     0, 0, 0, 32'h0E4);
  spec("GSB_TIME_CAP_W_FRAC",      0, 0, 0, 32'h0E8);
  spec("GSB_TIME_CAP_COUNT",       0, 0, 0, 32'h0EC);

  // Time base fields and reset values
  spec("GSB_TIME_CTRL_PPS_OUT_EN",     0, 0, 0, 32'h001);
  spec("GSB_TIME_CTRL_PPS_IN_EN",      0, 0, 0, 32'h002);
  spec("GSB_TIME_CTRL_CLEAR",          0, 0, 0, 32'h100);
  spec("GSB_TIME_STATUS_RATE_ARMED",   0, 0, 0, 32'h01);
  spec("GSB_TIME_STATUS_STEP_ARMED",   0, 0, 0, 32'h02);
  spec_read("GSB_TIME_STATUS_EPOCH", 2, 2);
  spec("GSB_TIME_STATUS_PPS_SEARCH",   0, 0, 0, 32'h10);
  spec("GSB_TIME_EVENT_PPS_CAPTURED",  0, 0, 0, 32'h1);
  spec("GSB_TIME_EVENT_RATE_APPLIED",  0, 0, 0, 32'h2);
  spec("GSB_TIME_EVENT_STEP_APPLIED",  0, 0, 0, 32'h4);
  spec("GSB_TIME_EVENT_PPS_OUT",       0, 0, 0, 32'h8);
  spec("GSB_TIME_ARM",                 0, 0, 0, 32'h1);
  spec("GSB_TIME_INCR_NOMINAL_LO",     0, 0, 0, 32'h5555_5555);
  spec("GSB_TIME_INCR_NOMINAL_HI",     0, 0, 0, 32'h215);

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  spec("GSB_PORT_BASE",              0, 0, 0, 32'h2_0000);
  spec("GSB_PORT_BASE",              7, 0, 0, 32'h2_1C00);
  spec("GSB_PORT_CONTROL",           0, 0, 0, 32'h000);
  spec("GSB_PORT_STATUS",            0, 0, 0, 32'h004);
  spec("GSB_PORT_MAX_LENGTH",        0, 0, 0, 32'h008);
  spec("GSB_PORT_PROBE_ETHERTYPE",   0, 0, 0, 32'h00C);
  spec("GSB_PORT_FRAMES_LO",         0, 0, 0, 32'h040);
  spec("GSB_PORT_FRAMES_HI",         0, 0, 0, 32'h044);
  spec("GSB_PORT_GOOD_FRAMES_LO",    0, 0, 0, 32'h048);
  spec("GSB_PORT_GOOD_FRAMES_HI",    0, 0, 0, 32'h04C);
  spec("GSB_PORT_BYTES_LO",          0, 0, 0, 32'h050);
  spec("GSB_PORT_BYTES_HI",          0, 0, 0, 32'h054);
  spec("GSB_PORT_FCS_ERRORS",        0, 0, 0, 32'h058);
  spec("GSB_PORT_RUNTS",             0, 0, 0, 32'h05C);
  spec("GSB_PORT_OVERSIZE",          0, 0, 0, 32'h060);
  spec("GSB_PORT_CODE_ERRORS",       0, 0, 0, 32'h064);
  spec("GSB_PORT_PREAMBLE_ERRORS",   0, 0, 0, 32'h068);
  spec("GSB_PORT_GAP_ERRORS",        0, 0, 0, 32'h06C);
  spec("GSB_PORT_INGRESS_OVERRUNS",  0, 0, 0, 32'h070);
  spec("GSB_PORT_INGRESS_TRUNCATED", 0, 0, 0, 32'h074);
  spec("GSB_PORT_RECORD_PEAK",       0, 0, 0, 32'h078);

  // Port fields
  spec("GSB_PORT_CONTROL_RX_ENABLE", 0, 0, 0, 32'h001);
  spec("GSB_PORT_CONTROL_TX_ENABLE", 0, 0, 0, 32'h002);
  spec("GSB_PORT_CONTROL_CLEAR",     0, 0, 0, 32'h100);
  spec("GSB_PORT_STATUS_LOCKED",     0, 0, 0, 32'h1);
  spec("GSB_PORT_STATUS_IN_RESET",   0, 0, 0, 32'h2);
  spec("GSB_PORT_STATUS_SYNCED",     0, 0, 0, 32'h4);
  spec("GSB_PORT_MAX_LENGTH_MASK",   0, 0, 0, 32'h3FFF);

  // --------------------------------------------------------------------------
  // Classifier
  // --------------------------------------------------------------------------

  spec("GSB_CLS_CONTROL",            0, 0, 0, 32'h0000);
  spec("GSB_CLS_STATUS",             0, 0, 0, 32'h0004);
  spec("GSB_CLS_SIZES",              0, 0, 0, 32'h0008);
  spec("GSB_CLS_TICK_COUNT",         0, 0, 0, 32'h0010);
  spec("GSB_CLS_ORDER_COUNT",        0, 0, 0, 32'h0014);
  spec("GSB_CLS_PROBE_COUNT",        0, 0, 0, 32'h0018);
  spec("GSB_CLS_IGNORE_COUNT",       0, 0, 0, 32'h001C);
  spec("GSB_CLS_MISS_COUNT",         0, 0, 0, 32'h0020);
  spec("GSB_CLS_DEMOTE_COUNT",       0, 0, 0, 32'h0024);
  spec("GSB_CLS_STALE_MARKER_COUNT", 0, 0, 0, 32'h0028);
  spec("GSB_CLS_BARRIER_COUNT",      0, 0, 0, 32'h002C);
  spec("GSB_CLS_RULE_VALUE",         0, 0, 0, 32'h8000);
  spec("GSB_CLS_RULE_VALUE",       255, 4, 0, 32'hBFD0);
  spec("GSB_CLS_RULE_MASK",          0, 0, 0, 32'h8014);
  spec("GSB_CLS_RULE_MASK",        255, 4, 0, 32'hBFE4);
  spec("GSB_CLS_RULE_RESULT",        0, 0, 0, 32'h8028);
  spec("GSB_CLS_RULE_RESULT",      255, 0, 0, 32'hBFE8);
  spec("GSB_CLS_PROFILE_FIELD",      0, 0, 0, 32'hC000);
  spec("GSB_CLS_PROFILE_FIELD",     15, 3, 0, 32'hC3F0);
  spec("GSB_CLS_PROFILE_MASK_LO",    0, 0, 0, 32'hC004);
  spec("GSB_CLS_PROFILE_MASK_LO",   15, 3, 0, 32'hC3F4);
  spec("GSB_CLS_PROFILE_MASK_HI",    0, 0, 0, 32'hC008);
  spec("GSB_CLS_PROFILE_MASK_HI",   15, 3, 0, 32'hC3F8);

  // Classifier fields
  spec("GSB_CLS_CONTROL_CLEAR",          0, 0, 0, 32'h1);
  spec("GSB_CLS_STATUS_BARRIER_PENDING", 0, 0, 0, 32'h1);
  spec_read("GSB_CLS_STATUS_BARRIERS", 4, 3);
  spec_read("GSB_CLS_STATUS_ARRIVED", 8, 8);
  spec_read("GSB_CLS_STATUS_BARRIER_GEN", 16, 8);
  spec_read("GSB_CLS_STATUS_ACTIVE_GEN", 24, 8);
  spec_read("GSB_CLS_SIZES_NUM_RULES", 0, 16);
  spec_read("GSB_CLS_SIZES_NUM_PROFILES", 16, 8);
  spec_read("GSB_CLS_SIZES_NUM_PORTS", 24, 4);
  spec("GSB_CLS_RESULT",  0,  0,  0, 32'h8000_0000);
  spec("GSB_CLS_RESULT", -1,  0,  0, 32'h8000_0003);
  spec("GSB_CLS_RESULT",  0, -1,  0, 32'h8000_00F0);
  spec("GSB_CLS_RESULT",  0,  0, -1, 32'h8000_0F00);
  spec("GSB_CLS_FIELD",  -1,  0,  0, 32'h0000_007F);
  spec("GSB_CLS_FIELD",   0, -1,  0, 32'h0000_0F00);
  spec("GSB_ROLE_IGNORE", 0,  0,  0, 32'd0);
  spec("GSB_ROLE_TICK",   0,  0,  0, 32'd1);
  spec("GSB_ROLE_ORDER",  0,  0,  0, 32'd2);
  spec("GSB_ROLE_PROBE",  0,  0,  0, 32'd3);

  // --------------------------------------------------------------------------
  // Correlator
  // --------------------------------------------------------------------------

  spec("GSB_CORR_CONTROL",        0,  0, 0, 32'h0000);
  spec("GSB_CORR_STATUS",         0,  0, 0, 32'h0004);
  spec("GSB_CORR_UNMATCHED",      0,  0, 0, 32'h0010);
  spec("GSB_CORR_EXPIRED",        0,  0, 0, 32'h0014);
  spec("GSB_CORR_TABLE_FULL",     0,  0, 0, 32'h0018);
  spec("GSB_CORR_DUPLICATES",     0,  0, 0, 32'h001C);
  spec("GSB_CORR_REPEATS",        0,  0, 0, 32'h0020);
  spec("GSB_CORR_RETRACTS",       0,  0, 0, 32'h0024);
  spec("GSB_CORR_STALE_PENDING",  0,  0, 0, 32'h0028);
  spec("GSB_CORR_WAITS",          0,  0, 0, 32'h002C);
  spec("GSB_CORR_SAMPLES_LO",     0,  0, 0, 32'h0030);
  spec("GSB_CORR_SAMPLES_HI",     0,  0, 0, 32'h0034);
  spec("GSB_CORR_CYCLES_LO",      0,  0, 0, 32'h0038);
  spec("GSB_CORR_CYCLES_HI",      0,  0, 0, 32'h003C);
  spec("GSB_CORR_STASH_PEAK",     0,  0, 0, 32'h0040);
  spec("GSB_CORR_STASH_PEAK",     3,  0, 0, 32'h004C);
  spec("GSB_CORR_BANK_OPS_LO",    0,  0, 0, 32'h0060);
  spec("GSB_CORR_BANK_OPS_LO",    3,  0, 0, 32'h0078);
  spec("GSB_CORR_BANK_OPS_HI",    0,  0, 0, 32'h0064);
  spec("GSB_CORR_BANK_OPS_HI",    3,  0, 0, 32'h007C);
  spec("GSB_CORR_GROUP_ACTIVE",   0,  0, 0, 32'h1000);
  spec("GSB_CORR_GROUP_ACTIVE",   3, 15, 0, 32'h10FC);
  spec("GSB_CORR_GROUP",          0,  0, 0, 32'h8000);
  spec("GSB_CORR_GROUP",         15,  0, 0, 32'h803C);

  // Correlator fields
  spec("GSB_CORR_CONTROL_CLEAR",    0, 0, 0, 32'h1);
  spec("GSB_CORR_STATUS_IDLE",      0, 0, 0, 32'h1);
  spec("GSB_CORR_STATUS_READY",     0, 0, 0, 32'h2);
  spec_read("GSB_CORR_STASH_PEAK_VALUE", 0, 5);
  spec_write("GSB_CORR_GROUP_AGE", 0, 15, 32'h0);
  spec("GSB_CORR_GROUP_ALL_MATCH",  0, 0, 0, 32'h1_0000);
  spec("GSB_CORR_GROUP_RESTART",    0, 0, 0, 32'h2_0000);
  spec_read("GSB_CORR_GROUP_FVG", 24, 8);

  // --------------------------------------------------------------------------
  // Sample router
  // --------------------------------------------------------------------------

  spec("GSB_ROUTER_CONTROL",          0,  0, 0, 32'h0000);
  spec("GSB_ROUTER_STATUS",           0,  0, 0, 32'h0004);
  spec("GSB_ROUTER_INTERVAL_PERIOD",  0,  0, 0, 32'h0008);
  spec("GSB_ROUTER_SAMPLES",          0,  0, 0, 32'h0010);
  spec("GSB_ROUTER_HIST_SAMPLES",     0,  0, 0, 32'h0014);
  spec("GSB_ROUTER_DMA_SAMPLES",      0,  0, 0, 32'h0018);
  spec("GSB_ROUTER_BELOW_THRESHOLD",  0,  0, 0, 32'h001C);
  spec("GSB_ROUTER_UNMAPPED",         0,  0, 0, 32'h0020);
  spec("GSB_ROUTER_SWAPS",            0,  0, 0, 32'h0024);
  spec("GSB_ROUTER_SWAP_CONFLICTS",   0,  0, 0, 32'h0028);
  spec("GSB_ROUTER_MAP_ACTIVE",       0,  0, 0, 32'h1000);
  spec("GSB_ROUTER_MAP_ACTIVE",       3, 23, 0, 32'h135C);
  spec("GSB_ROUTER_THRESHOLD_ACTIVE", 0,  0, 0, 32'h1080);
  spec("GSB_ROUTER_THRESHOLD_ACTIVE", 3,  3, 0, 32'h138C);
  spec("GSB_ROUTER_MAP",              0,  0, 0, 32'h8000);
  spec("GSB_ROUTER_MAP",             23,  0, 0, 32'h805C);
  spec("GSB_ROUTER_THRESHOLD",        0,  0, 0, 32'h8080);
  spec("GSB_ROUTER_THRESHOLD",        3,  0, 0, 32'h808C);

  // Router fields
  spec("GSB_ROUTER_CONTROL_CLEAR",       0, 0, 0, 32'h1);
  spec("GSB_ROUTER_CONTROL_SWAP",        0, 0, 0, 32'h2);
  spec("GSB_ROUTER_STATUS_ACTIVE_BANK",  0, 0, 0, 32'h1);
  spec("GSB_ROUTER_STATUS_SWAP_PENDING", 0, 0, 0, 32'h2);
  spec("GSB_ROUTER_STATUS_SPLIT_ACTIVE", 0, 0, 0, 32'h4);
  spec_read("GSB_ROUTER_STATUS_SPLIT_GEN", 8, 8);
  spec_read("GSB_ROUTER_STATUS_INTERVAL", 16, 16);
  spec_write("GSB_ROUTER_MAP_HIST", 0, 5, 32'h0000_0100);
  spec_write("GSB_ROUTER_MAP_RING", 16, 2, 32'h0100_0000);

  // --------------------------------------------------------------------------
  // Histogram engine
  // --------------------------------------------------------------------------

  spec("GSB_HIST_STATUS",            0,   0, 0, 32'h0000);
  spec("GSB_HIST_BANK0_INTERVAL",    0,   0, 0, 32'h0004);
  spec("GSB_HIST_BANK1_INTERVAL",    0,   0, 0, 32'h0008);
  spec("GSB_HIST_FROZEN_INTERVAL",   0,   0, 0, 32'h000C);
  spec("GSB_HIST_QUANTILE_RESULT",   0,   0, 0, 32'h0400);
  spec("GSB_HIST_QUANTILE_RESULT",  31,   3, 0, 32'h05FC);
  spec("GSB_HIST_STAT_COUNT_LO",     0,   0, 0, 32'h1000);
  spec("GSB_HIST_STAT_COUNT_LO",    31,   0, 0, 32'h17C0);
  spec("GSB_HIST_STAT_COUNT_HI",     0,   0, 0, 32'h1004);
  spec("GSB_HIST_STAT_COUNT_HI",    31,   0, 0, 32'h17C4);
  spec("GSB_HIST_STAT_MIN",          0,   0, 0, 32'h1008);
  spec("GSB_HIST_STAT_MIN",         31,   0, 0, 32'h17C8);
  spec("GSB_HIST_STAT_MAX",          0,   0, 0, 32'h100C);
  spec("GSB_HIST_STAT_MAX",         31,   0, 0, 32'h17CC);
  spec("GSB_HIST_STAT_SUM_LO",       0,   0, 0, 32'h1010);
  spec("GSB_HIST_STAT_SUM_LO",      31,   0, 0, 32'h17D0);
  spec("GSB_HIST_STAT_SUM_HI",       0,   0, 0, 32'h1014);
  spec("GSB_HIST_STAT_SUM_HI",      31,   0, 0, 32'h17D4);
  spec("GSB_HIST_STAT_SUMSQ",        0,   0, 0, 32'h1018);
  spec("GSB_HIST_STAT_SUMSQ",        0,   2, 0, 32'h1020);
  spec("GSB_HIST_STAT_SUMSQ",       31,   2, 0, 32'h17E0);
  spec("GSB_HIST_MAP_CONFIG",        0,   0, 0, 32'h8000);
  spec("GSB_HIST_MAP_CONFIG",       31,   0, 0, 32'h80F8);
  spec("GSB_HIST_MAP_OFFSET",        0,   0, 0, 32'h8004);
  spec("GSB_HIST_MAP_OFFSET",       31,   0, 0, 32'h80FC);
  spec("GSB_HIST_QUANTILE_FRACTION", 0,   0, 0, 32'h8400);
  spec("GSB_HIST_QUANTILE_FRACTION", 3,   0, 0, 32'h840C);
  spec("GSB_HIST_BIN_LO",            0,   0, 0, 32'h8_0000);
  spec("GSB_HIST_BIN_LO",           31, 511, 0, 32'h9_FFF8);
  spec("GSB_HIST_BIN_HI",            0,   0, 0, 32'h8_0004);
  spec("GSB_HIST_BIN_HI",           31, 511, 0, 32'h9_FFFC);

  // Histogram fields
  spec("GSB_HIST_STATUS_ACTIVE_BANK",  0, 0, 0, 32'h01);
  spec("GSB_HIST_STATUS_FROZEN_VALID", 0, 0, 0, 32'h02);
  spec("GSB_HIST_STATUS_FROZEN_BANK",  0, 0, 0, 32'h04);
  spec("GSB_HIST_STATUS_SCAN_BUSY",    0, 0, 0, 32'h08);
  spec("GSB_HIST_STATUS_INIT_BUSY",    0, 0, 0, 32'h10);
  spec("GSB_HIST_STATUS_RESULT_VALID", 0, 0, 0, 32'h20);
  spec("GSB_HIST_QUANTILE_VALID",      0, 0, 0, 32'h8000_0000);
  spec_read("GSB_HIST_QUANTILE_BIN", 0, 9);
  spec_read("GSB_HIST_INTERVAL_VALUE", 0, 16);
  spec("GSB_HIST_MAP_LINEAR",          0, 0, 0, 32'h1);
  spec_write("GSB_HIST_MAP_SHIFT", 8, 5, 32'h0);

  // --------------------------------------------------------------------------
  // Probe generator
  // --------------------------------------------------------------------------

  spec("GSB_PGEN_CONTROL",         0, 0, 0, 32'h0000);
  spec("GSB_PGEN_STATUS",          0, 0, 0, 32'h0004);
  spec("GSB_PGEN_ETHERTYPE",       0, 0, 0, 32'h0008);
  spec("GSB_PGEN_FRAMES_LO",       0, 0, 0, 32'h0100);
  spec("GSB_PGEN_FRAMES_LO",       7, 0, 0, 32'h0170);
  spec("GSB_PGEN_FRAMES_HI",       0, 0, 0, 32'h0104);
  spec("GSB_PGEN_FRAMES_HI",       7, 0, 0, 32'h0174);
  spec("GSB_PGEN_ABANDONED",       0, 0, 0, 32'h0108);
  spec("GSB_PGEN_ABANDONED",       7, 0, 0, 32'h0178);
  spec("GSB_PGEN_SEQUENCE",        0, 0, 0, 32'h010C);
  spec("GSB_PGEN_SEQUENCE",        7, 0, 0, 32'h017C);
  spec("GSB_PGEN_LANE_ACTIVE",     0, 0, 0, 32'h1000);
  spec("GSB_PGEN_LANE_ACTIVE",     3, 7, 0, 32'h13E0);
  spec("GSB_PGEN_LANE",            0, 0, 0, 32'h8000);
  spec("GSB_PGEN_LANE",            7, 0, 0, 32'h80E0);
  spec("GSB_PGEN_LANE_CONTROL",    0, 0, 0, 32'h00);
  spec("GSB_PGEN_LANE_INTERVAL",   0, 0, 0, 32'h04);
  spec("GSB_PGEN_LANE_LENGTH",     0, 0, 0, 32'h08);
  spec("GSB_PGEN_LANE_DST_MAC_LO", 0, 0, 0, 32'h0C);
  spec("GSB_PGEN_LANE_DST_MAC_HI", 0, 0, 0, 32'h10);
  spec("GSB_PGEN_LANE_SRC_MAC_LO", 0, 0, 0, 32'h14);
  spec("GSB_PGEN_LANE_SRC_MAC_HI", 0, 0, 0, 32'h18);

  // Probe generator fields
  spec("GSB_PGEN_CONTROL_CLEAR", 0, 0, 0, 32'h1);
  spec_read("GSB_PGEN_STATUS_BUSY", 0, 8);
  spec("GSB_PGEN_LANE_ENABLE",   0, 0, 0, 32'h1);
  spec_write("GSB_PGEN_LANE_PRBS", 4, 2, 32'h0);
  spec_write("GSB_PGEN_LANE_STREAM", 8, 3, 32'h0);

  // --------------------------------------------------------------------------
  // Probe checker
  // --------------------------------------------------------------------------

  spec("GSB_PCHK_CONTROL",         0, 0, 0, 32'h0000);
  spec("GSB_PCHK_STATUS",          0, 0, 0, 32'h0004);
  spec("GSB_PCHK_LOCK_RUN",        0, 0, 0, 32'h0008);
  spec("GSB_PCHK_LOCK_WINDOW",     0, 0, 0, 32'h000C);
  spec("GSB_PCHK_LOCK_THRESHOLD",  0, 0, 0, 32'h0010);
  spec("GSB_PCHK_STREAM_COUNT_LO", 0, 0, 0, 32'h0100);
  spec("GSB_PCHK_STREAM_COUNT_LO", 7, 6, 0, 32'h02F0);
  spec("GSB_PCHK_STREAM_COUNT_HI", 0, 0, 0, 32'h0104);
  spec("GSB_PCHK_STREAM_COUNT_HI", 7, 6, 0, 32'h02F4);
  spec("GSB_PCHK_EXPECTED",        0, 0, 0, 32'h0138);
  spec("GSB_PCHK_EXPECTED",        7, 0, 0, 32'h02F8);
  spec("GSB_PCHK_LANE_COUNT_LO",   0, 0, 0, 32'h0400);
  spec("GSB_PCHK_LANE_COUNT_LO",   7, 7, 0, 32'h05F8);
  spec("GSB_PCHK_LANE_COUNT_HI",   0, 0, 0, 32'h0404);
  spec("GSB_PCHK_LANE_COUNT_HI",   7, 7, 0, 32'h05FC);
  spec("GSB_PCHK_STREAM_ACTIVE",   0, 0, 0, 32'h1000);
  spec("GSB_PCHK_STREAM_ACTIVE",   3, 7, 0, 32'h131C);
  spec("GSB_PCHK_STREAM",          0, 0, 0, 32'h8000);
  spec("GSB_PCHK_STREAM",          7, 0, 0, 32'h801C);

  // Probe checker fields and counter indexes
  spec("GSB_PCHK_CONTROL_CLEAR",   0, 0, 0, 32'h1);
  spec("GSB_PCHK_CONTROL_RESTART", 0, 0, 0, 32'h0100);
  spec("GSB_PCHK_CONTROL_RESTART", 7, 0, 0, 32'h8000);
  spec_read("GSB_PCHK_STATUS_LOCKED", 0, 8);
  spec_read("GSB_PCHK_STATUS_STARTED", 8, 8);
  spec_read("GSB_PCHK_STATUS_STREAMS", 16, 8);
  spec("GSB_PCHK_STREAM_ENABLE",   0, 0, 0, 32'h1);
  spec_write("GSB_PCHK_STREAM_PORT", 4, 3, 32'h0);
  spec_write("GSB_PCHK_STREAM_ORDER", 8, 2, 32'h0);
  spec("GSB_PCHK_RECEIVED",        0, 0, 0, 32'd0);
  spec("GSB_PCHK_LOST",            0, 0, 0, 32'd1);
  spec("GSB_PCHK_DUPLICATE",       0, 0, 0, 32'd2);
  spec("GSB_PCHK_REORDERED",       0, 0, 0, 32'd3);
  spec("GSB_PCHK_LATE",            0, 0, 0, 32'd4);
  spec("GSB_PCHK_BAD",             0, 0, 0, 32'd5);
  spec("GSB_PCHK_FLUSHED",         0, 0, 0, 32'd6);
  spec("GSB_PCHK_CHECKED_BITS",    0, 0, 0, 32'd0);
  spec("GSB_PCHK_ERROR_BITS",      0, 0, 0, 32'd1);
  spec("GSB_PCHK_UNLOCKED_BITS",   0, 0, 0, 32'd2);
  spec("GSB_PCHK_LOCK_GAINS",      0, 0, 0, 32'd3);
  spec("GSB_PCHK_LOCK_LOSSES",     0, 0, 0, 32'd4);
  spec("GSB_PCHK_FRAMES",          0, 0, 0, 32'd5);
  spec("GSB_PCHK_MISROUTED",       0, 0, 0, 32'd6);
  spec("GSB_PCHK_RESEEDS",         0, 0, 0, 32'd7);

  // --------------------------------------------------------------------------
  // Record DMA
  // --------------------------------------------------------------------------

  spec("GSB_DMA_CONTROL",            0, 0, 0, 32'h000);
  spec("GSB_DMA_STATUS",             0, 0, 0, 32'h004);
  spec("GSB_DMA_IRQ_STATUS",         0, 0, 0, 32'h008);
  spec("GSB_DMA_STRAY_RESPONSES",    0, 0, 0, 32'h00C);
  spec("GSB_DMA_RING",               0, 0, 0, 32'h100);
  spec("GSB_DMA_RING",               3, 0, 0, 32'h400);
  spec("GSB_DMA_RING_CONTROL",       0, 0, 0, 32'h00);
  spec("GSB_DMA_RING_SIZE",          0, 0, 0, 32'h04);
  spec("GSB_DMA_RING_BASE_LO",       0, 0, 0, 32'h08);
  spec("GSB_DMA_RING_BASE_HI",       0, 0, 0, 32'h0C);
  spec("GSB_DMA_RING_WRITE_INDEX",   0, 0, 0, 32'h10);
  spec("GSB_DMA_RING_READ_INDEX",    0, 0, 0, 32'h14);
  spec("GSB_DMA_RING_FLUSH_TIMEOUT", 0, 0, 0, 32'h18);
  spec("GSB_DMA_RING_IRQ_COUNT",     0, 0, 0, 32'h1C);
  spec("GSB_DMA_RING_IRQ_TIMEOUT",   0, 0, 0, 32'h20);
  spec("GSB_DMA_RING_RECORD_NUMBER", 0, 0, 0, 32'h24);
  spec("GSB_DMA_RING_WRITTEN_LO",    0, 0, 0, 32'h30);
  spec("GSB_DMA_RING_WRITTEN_HI",    0, 0, 0, 32'h34);
  spec("GSB_DMA_RING_DROP_FULL",     0, 0, 0, 32'h38);
  spec("GSB_DMA_RING_DROP_STAGING",  0, 0, 0, 32'h3C);
  spec("GSB_DMA_RING_DROP_STOPPED",  0, 0, 0, 32'h40);
  spec("GSB_DMA_RING_ERRORS",        0, 0, 0, 32'h44);

  // DMA fields
  spec("GSB_DMA_CONTROL_CLEAR",      0, 0, 0, 32'h1);
  spec_read("GSB_DMA_STATUS_ENABLED", 0, 4);
  spec_read("GSB_DMA_STATUS_STOPPED", 4, 4);
  spec_read("GSB_DMA_STATUS_BUSY", 8, 4);
  spec_read("GSB_DMA_STATUS_OUTSTANDING", 16, 6);
  spec("GSB_DMA_IRQ_MODERATION",     0, 0, 0, 32'h01);
  spec("GSB_DMA_IRQ_MODERATION",     3, 0, 0, 32'h08);
  spec("GSB_DMA_IRQ_ERROR",          0, 0, 0, 32'h10);
  spec("GSB_DMA_IRQ_ERROR",          3, 0, 0, 32'h80);
  spec("GSB_DMA_RING_ENABLE",        0, 0, 0, 32'h1);

endfunction
