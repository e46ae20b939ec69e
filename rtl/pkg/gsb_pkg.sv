// ============================================================================
// gsb_pkg.sv : shared configuration, widths and transaction types
// ============================================================================

package gsb_pkg;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  typedef struct packed {
    int unsigned num_ports;          // port front ends and replicas
    int unsigned num_rules;          // ternary rules
    int unsigned num_profiles;       // key profiles
    int unsigned num_groups;         // correlation groups
    int unsigned table_banks;        // correlator banks
    int unsigned buckets_per_half;   // buckets in each half of a bank
    int unsigned ways;               // ways per bucket
    int unsigned stash_depth;        // stash entries per bank
    int unsigned ring_depth;         // order ring entries per port
    int unsigned num_hists;          // histograms
    int unsigned num_bins;           // bins per histogram
    int unsigned rec_fifo_depth;     // frame-record RAM FIFO per port
    int unsigned rec_cdc_depth;      // frame-record clock-crossing FIFO per port
    int unsigned tc_fifo_depth;      // time/control FIFO per port
    int unsigned ptx_fifo_depth;     // probe transmit FIFO per port
    int unsigned bank_queue_depth;   // correlator per-bank operation queue
    int unsigned sample_fifo_depth;  // router input FIFOs
    int unsigned probe_lanes;        // probe generator and checker lanes
    int unsigned dma_rings;          // host rings
    int unsigned dma_outstanding;    // outstanding AXI4 bursts
    int unsigned dma_stage_records;  // staged records per ring
    int unsigned probe_streams;      // probe streams (2, 4 or 8)
    int unsigned probe_pend_depth;   // probe descriptors per port awaiting a verdict
    int unsigned probe_sample_depth; // probe checker sample buffer
  } gsb_cfg_t;

  localparam gsb_cfg_t GSB_CFG_FULL = '{
    num_ports:          8,
    num_rules:          256,
    num_profiles:       16,
    num_groups:         16,
    table_banks:        4,
    buckets_per_half:   1024,
    ways:               4,
    stash_depth:        16,
    ring_depth:         128,
    num_hists:          32,
    num_bins:           512,
    rec_fifo_depth:     128,
    rec_cdc_depth:      16,
    tc_fifo_depth:      16,
    ptx_fifo_depth:     32,
    bank_queue_depth:   16,
    sample_fifo_depth:  16,
    probe_lanes:        8,
    dma_rings:          4,
    dma_outstanding:    32,
    dma_stage_records:  64,
    probe_streams:      8,
    probe_pend_depth:   4,
    probe_sample_depth: 16
  };

  // Reduced sizes for unit tests, formal and layout trials. Table and
  // histogram arrays shrink while every field width stays the full one.
  localparam gsb_cfg_t GSB_CFG_SMALL = '{
    num_ports:          8,
    num_rules:          16,
    num_profiles:       16,
    num_groups:         16,
    table_banks:        4,
    buckets_per_half:   256,
    ways:               4,
    stash_depth:        4,
    ring_depth:         128,
    num_hists:          4,
    num_bins:           512,
    rec_fifo_depth:     128,
    rec_cdc_depth:      16,
    tc_fifo_depth:      16,
    ptx_fifo_depth:     32,
    bank_queue_depth:   16,
    sample_fifo_depth:  16,
    probe_lanes:        8,
    dma_rings:          4,
    dma_outstanding:    32,
    dma_stage_records:  64,
    probe_streams:      4,
    probe_pend_depth:   4,
    probe_sample_depth: 8
  };

  // Layout of one unit or sub-module at a time. Lane, rule, profile,
  // histogram and table counts and queue depths shrink toward the size of one
  // layout, while every datapath, counter and RAM macro keeps its full size.
  localparam gsb_cfg_t GSB_CFG_LAYOUT = '{
    num_ports:          2,
    num_rules:          16,
    num_profiles:       4,
    num_groups:         16,
    table_banks:        4,
    buckets_per_half:   256,
    ways:               4,
    stash_depth:        2,
    ring_depth:         128,
    num_hists:          4,
    num_bins:           512,
    rec_fifo_depth:     128,
    rec_cdc_depth:      8,
    tc_fifo_depth:      4,
    ptx_fifo_depth:     16,
    bank_queue_depth:   4,
    sample_fifo_depth:  4,
    probe_lanes:        2,
    dma_rings:          4,
    dma_outstanding:    32,
    dma_stage_records:  64,
    probe_streams:      2,
    probe_pend_depth:   4,
    probe_sample_depth: 4
  };

  // Gate-level simulation size. Two ports and shallow queues keep the whole
  // netlist small enough to simulate, at the field widths of the full design.
  localparam gsb_cfg_t GSB_CFG_GATE = '{
    num_ports:          2,
    num_rules:          16,
    num_profiles:       16,
    num_groups:         16,
    table_banks:        4,
    buckets_per_half:   256,
    ways:               4,
    stash_depth:        2,
    ring_depth:         128,
    num_hists:          4,
    num_bins:           512,
    rec_fifo_depth:     128,
    rec_cdc_depth:      16,
    tc_fifo_depth:      4,
    ptx_fifo_depth:     16,
    bank_queue_depth:   4,
    sample_fifo_depth:  4,
    probe_lanes:        2,
    dma_rings:          4,
    dma_outstanding:    8,
    dma_stage_records:  8,
    probe_streams:      2,
    probe_pend_depth:   4,
    probe_sample_depth: 8
  };

  // --------------------------------------------------------------------------
  // Named widths
  // --------------------------------------------------------------------------

  localparam int unsigned MAX_PORTS       = 8;
  localparam int unsigned PORT_W          = 3;
  localparam int unsigned TAG_W           = 8;
  localparam int unsigned GEN_W           = 8;
  localparam int unsigned SLOT_W          = 2;
  localparam int unsigned NUM_SLOTS       = 4;
  localparam int unsigned EPOCH_W         = 2;
  localparam int unsigned RULE_IDX_W      = 8;
  localparam int unsigned GROUP_W         = 4;
  localparam int unsigned PROFILE_W       = 4;
  localparam int unsigned KEY_W           = 64;
  localparam int unsigned RULE_KEY_W      = 160;
  localparam int unsigned FIELDS_PER_PROF = 4;
  localparam int unsigned FIELD_OFFSET_W  = 7;
  localparam int unsigned FIELD_SIZE_W    = 4;
  localparam int unsigned LEN_W           = 14;
  localparam int unsigned GAP_ERR_W       = 8;

  // XGMII and frames
  localparam int unsigned XGMII_DATA_W = 64;
  localparam int unsigned XGMII_CTRL_W = 8;
  localparam int unsigned LANES        = 8;
  localparam int unsigned LANE_W       = 3;
  localparam int unsigned WORD_BYTES   = 8;
  localparam int unsigned BYTE_CNT_W   = 4;
  localparam int unsigned WIN_WORDS    = 16;
  localparam int unsigned WIN_BYTES    = 128;
  localparam int unsigned WIN_W        = WIN_BYTES * 8;
  localparam int unsigned WIN_CNT_W    = 8;
  localparam int unsigned MIN_FRAME    = 64;
  localparam int unsigned MAX_FRAME    = 9216;

  localparam logic [7:0] XGMII_IDLE  = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM  = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [7:0] PREAMBLE    = 8'h55;
  localparam logic [7:0] SFD         = 8'hD5;

  localparam logic [15:0] ETH_VLAN_C     = 16'h8100;
  localparam logic [15:0] ETH_VLAN_S     = 16'h88A8;
  localparam logic [15:0] ETH_IPV4       = 16'h0800;
  localparam logic [15:0] ETH_IPV6       = 16'h86DD;
  localparam logic [15:0] ETH_PROBE_DFLT = 16'h88B5;
  localparam logic [7:0]  IP_PROTO_TCP   = 8'd6;
  localparam logic [7:0]  IP_PROTO_UDP   = 8'd17;

  // Time: unstepped time U in ns with 16 fraction bits
  localparam int unsigned TIME_NS_W     = 64;
  localparam int unsigned TIME_FRAC_W   = 16;
  localparam int unsigned TIME_W        = TIME_NS_W + TIME_FRAC_W;
  localparam int unsigned INCR_FRAC_W   = 40;
  localparam int unsigned TICK_TIME_W   = 32;  // U in 1/16 ns, stored tick time
  localparam int unsigned DEADLINE_W    = 16;  // U in 64 ns units
  localparam int unsigned AGE_LIMIT_W   = 15;  // 64 ns units
  localparam int unsigned GUARD64       = 64;  // reclaim guard, 64 ns units
  localparam int unsigned COMMIT_LEAD   = 32;  // core cycles from accept to T_c
  localparam int unsigned SAMPLE_PERIOD = 64;  // core cycles between time samples
  localparam int unsigned ARM_GUARD_NS  = 1024;  // re-arm refused this close to U_apply

  // 320 ps per byte lane in 1/65536 ns, rounded to nearest
  localparam logic [TIME_FRAC_W+1:0] LANE_OFFSET[LANES] = '{
    18'd0, 18'd20972, 18'd41943, 18'd62915, 18'd83886, 18'd104858, 18'd125829, 18'd146801
  };

  // Correlation table
  localparam int unsigned BANK_W        = 2;
  localparam int unsigned BUCKET_W      = 10;
  localparam int unsigned SUBARRAY_W    = 2;
  localparam int unsigned ROW_W         = 8;
  localparam int unsigned WAY_W         = 2;
  localparam int unsigned KEY_HI_LSB    = 22;
  localparam int unsigned KEY_HI_W      = KEY_W - KEY_HI_LSB;
  localparam int unsigned LEFT_IDX_LSB  = 2;
  localparam int unsigned RIGHT_IDX_LSB = 12;
  localparam int unsigned ENTRY_W       = 128;
  localparam int unsigned RING_IDX_W    = 7;

  // Histograms and samples
  localparam int unsigned HIST_W        = 5;
  localparam int unsigned BIN_W         = 9;
  localparam int unsigned COUNT_W       = 48;
  localparam int unsigned INTERVAL_W    = 16;
  localparam int unsigned HIST_WORD_W   = 64;
  localparam int unsigned LATENCY_W     = 32;  // signed, 1/16 ns
  localparam int unsigned SUM_W         = 64;
  localparam int unsigned SUMSQ_W       = 96;
  localparam int unsigned QUANTILES     = 4;
  localparam int unsigned QUANTILE_W    = 16;
  localparam int unsigned SOURCE_W      = 5;  // 0..15 groups, 16..23 probe streams
  localparam int unsigned PROBE_SOURCE0 = 16;
  localparam int unsigned STREAM_W      = 3;
  localparam int unsigned SEQ_W         = 32;
  localparam int unsigned RING_W        = 2;
  localparam int unsigned RECORD_W      = 256;
  localparam int unsigned HIST_UNDERFLOW_BIN = 0;
  localparam int unsigned HIST_OVERFLOW_BIN  = 511;

  // Register bus and AXI
  localparam int unsigned REG_ADDR_W   = 20;
  localparam int unsigned REG_DATA_W   = 32;
  localparam int unsigned AXIL_ADDR_W  = 20;
  localparam int unsigned AXI_ADDR_W   = 64;
  localparam int unsigned AXI_DATA_W   = 128;
  localparam int unsigned AXI_ID_W     = 2;
  localparam int unsigned REG_TIMEOUT  = 256;

  // --------------------------------------------------------------------------
  // Register blocks (addr[19:16]); addr[15] set marks a shadow register
  // --------------------------------------------------------------------------

  localparam int unsigned BLK_W       = 4;
  localparam int unsigned BLK_LSB     = 16;
  localparam int unsigned SHADOW_BIT  = 15;

  typedef enum logic [BLK_W-1:0] {
    BLK_CONTROL   = 4'h0,
    BLK_TIME      = 4'h1,
    BLK_PORT      = 4'h2,
    BLK_CLASSIFY  = 4'h3,
    BLK_CORR      = 4'h4,
    BLK_ROUTER    = 4'h5,
    BLK_HIST      = 4'h6,
    BLK_PROBE_GEN = 4'h7,
    BLK_HIST_BINS = 4'h8,  // 0x80000 to 0x9FFFF, two blocks
    BLK_HIST_BIN2 = 4'h9,
    BLK_PROBE_CHK = 4'hA,
    BLK_DMA       = 4'hB
  } gsb_block_e;

  // --------------------------------------------------------------------------
  // Common enumerations
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ROLE_IGNORE = 2'd0,
    ROLE_TICK   = 2'd1,
    ROLE_ORDER  = 2'd2,
    ROLE_PROBE  = 2'd3
  } gsb_role_e;

  typedef enum logic [1:0] {
    ENTRY_FREE    = 2'd0,
    ENTRY_PENDING = 2'd1,
    ENTRY_VALID   = 2'd2
  } gsb_entry_state_e;

  typedef enum logic [2:0] {
    OP_INSERT       = 3'd0,
    OP_LOOKUP       = 3'd1,
    OP_TICK_COMMIT  = 3'd2,
    OP_RETRACT      = 3'd3,
    OP_ORDER_COMMIT = 3'd4,
    OP_SWEEP        = 3'd5
  } gsb_op_e;

  typedef enum logic [1:0] {
    FREC_START  = 2'd0,
    FREC_DATA   = 2'd1,
    FREC_END    = 2'd2,
    FREC_MARKER = 2'd3
  } gsb_frec_kind_e;

  typedef enum logic [2:0] {
    TC_SAMPLE = 3'd0,  // time sample U
    TC_SYNC   = 3'd1,  // generation, epoch, U, barrier state after a reset
    TC_COMMIT = 3'd2,  // new generation from T_c
    TC_STEP   = 3'd3,  // new epoch from U_apply
    TC_RATE   = 3'd4   // new increment from U_apply
  } gsb_tc_kind_e;

  typedef enum logic {
    VERDICT_END   = 1'b0,
    VERDICT_FLUSH = 1'b1
  } gsb_verdict_kind_e;

  typedef enum logic {
    MAP_LOG    = 1'b0,
    MAP_LINEAR = 1'b1
  } gsb_map_mode_e;

  typedef enum logic {
    POLICY_FIRST = 1'b0,
    POLICY_ALL   = 1'b1
  } gsb_policy_e;

  typedef enum logic [1:0] {
    PRBS7  = 2'd0,
    PRBS15 = 2'd1,
    PRBS23 = 2'd2,
    PRBS31 = 2'd3
  } gsb_prbs_e;

  typedef enum logic [1:0] {
    HIST_SAMPLE = 2'd0,  // count one value into a bank
    HIST_FREEZE = 2'd1,  // bank closes; scan starts when the pipeline is empty
    HIST_OPEN   = 2'd2   // bank opens with a new interval number
  } gsb_hist_kind_e;

  // --------------------------------------------------------------------------
  // Time
  // --------------------------------------------------------------------------

  typedef logic [TIME_W-1:0] gsb_time_t;  // {ns[63:0], frac[15:0]}

  typedef struct packed {
    gsb_time_t          u;       // unstepped time
    logic [EPOCH_W-1:0] epoch;
    logic               locked;
  } gsb_ts_t;

  typedef struct packed {
    gsb_tc_kind_e                   kind;
    gsb_time_t                      u;     // sample U, T_c or U_apply
    logic [GEN_W-1:0]               gen;
    logic [EPOCH_W-1:0]             epoch;
    logic                           barrier_pending;
    logic [INCR_FRAC_W+2-1:0]       incr;  // ns per core cycle, 2.40 fixed point
  } gsb_tc_msg_t;

  // --------------------------------------------------------------------------
  // Frame records, port to core
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic bad_fcs;
    logic runt;
    logic oversize;
    logic code_error;
    logic start_in_frame;
    logic bad_preamble;
    logic truncated;      // ended by a port reset
    logic reserved;
  } gsb_frame_err_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    gsb_ts_t          ts;
    logic [GEN_W-1:0] gen;
  } gsb_frame_start_t;

  typedef struct packed {
    logic                 good;
    logic [LEN_W-1:0]     length;      // bytes from destination MAC to FCS
    gsb_frame_err_t       errors;
    logic [GAP_ERR_W-1:0] gap_errors;  // saturating, seen before this frame
  } gsb_frame_end_t;

  typedef struct packed {
    gsb_frec_kind_e          kind;
    logic [63:0]             data;
    logic [BYTE_CNT_W-1:0]   bytes;      // valid bytes in data, DATA only
    logic                    end_valid;  // end fields on this DATA or END entry
    logic                    marker;     // DATA or END also brings a marker of start.gen
    gsb_frame_start_t        start;      // START; MARKER uses start.gen
    gsb_frame_end_t          fend;
  } gsb_frec_t;

  // --------------------------------------------------------------------------
  // Windows, descriptors and verdicts
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [PORT_W-1:0]    port;
    logic [TAG_W-1:0]     tag;
    gsb_ts_t              ts;
    logic [GEN_W-1:0]     gen;
    logic [WIN_CNT_W-1:0] bytes;       // valid window bytes, up to 128
    logic                 ended;       // frame ended inside the window
    logic [LEN_W-1:0]     length;      // frame length when ended
    logic                 marker;      // generation marker, no frame
    logic [WIN_W-1:0]     data;        // byte i at [8*i +: 8]
  } gsb_window_t;

  // Probe-EtherType frame words to the probe checker lane of a port
  typedef struct packed {
    logic                  sof;        // first data word of the frame
    logic                  eof;        // last data word, end fields valid
    logic [PORT_W-1:0]     port;
    logic [TAG_W-1:0]      tag;
    logic [63:0]           data;
    logic [BYTE_CNT_W-1:0] bytes;
    gsb_ts_t               ts;         // receive SOF
    logic [GEN_W-1:0]      gen;
    gsb_frame_end_t        fend;
  } gsb_probe_word_t;

  // Probe transmit words, core to port
  typedef struct packed {
    logic                  sof;
    logic                  eof;
    logic [63:0]           data;
    logic [BYTE_CNT_W-1:0] bytes;
  } gsb_ptx_word_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    gsb_ts_t             tx_ts;
  } gsb_probe_hdr_t;

  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [TAG_W-1:0]      tag;
    gsb_role_e             role;
    logic [GROUP_W-1:0]    group;
    logic [RULE_IDX_W-1:0] rule;
    logic [KEY_W-1:0]      key;
    gsb_ts_t               ts;
    logic [GEN_W-1:0]      gen;
    gsb_probe_hdr_t        probe;
  } gsb_desc_t;

  typedef struct packed {
    gsb_verdict_kind_e kind;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    logic              good;
    logic [LEN_W-1:0]  length;
    gsb_frame_err_t    errors;
  } gsb_verdict_t;

  // --------------------------------------------------------------------------
  // Correlation table
  // --------------------------------------------------------------------------

  localparam int unsigned ENTRY_TIME_W = TICK_TIME_W - 1;  // stored tick time, t16 mod 2^31

  typedef struct packed {
    gsb_entry_state_e        state;
    logic                    matched;
    logic [KEY_HI_W-1:0]     key_hi;
    logic [BUCKET_W-1:0]     key_alt;   // index bits of the other half
    logic [GROUP_W-1:0]      group;
    logic [GEN_W-1:0]        gen;
    logic [ENTRY_TIME_W-1:0] tick_time;
    logic [EPOCH_W-1:0]      epoch;
    logic                    locked;
    logic [PORT_W-1:0]       port;
    logic [TAG_W-1:0]        tag;
    logic [DEADLINE_W-1:0]   deadline;
  } gsb_entry_t;

  typedef struct packed {
    gsb_op_e                op;
    logic [KEY_W-1:0]       key;
    logic [GROUP_W-1:0]     group;
    logic [GEN_W-1:0]       gen;
    logic [TICK_TIME_W-1:0] time16;     // tick or order SOF U, 1/16 ns
    logic [EPOCH_W-1:0]     epoch;
    logic                   locked;
    logic [PORT_W-1:0]      port;
    logic [TAG_W-1:0]       tag;
    logic [DEADLINE_W-1:0]  deadline;   // insert only
    logic                   policy_first;
    logic [GEN_W-1:0]       first_valid_gen;
    logic [BUCKET_W-1:0]    sweep_bucket;
  } gsb_tbl_op_t;

  typedef struct packed {
    gsb_op_e           op;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    logic              inserted;       // insert found a way
    logic              wait_valid;     // lookup or order commit found a PENDING tick first
    logic [PORT_W-1:0] wait_port;
    logic [TAG_W-1:0]  wait_tag;
    logic              sample_valid;
  } gsb_tbl_rsp_t;

  // --------------------------------------------------------------------------
  // Samples, histogram requests and records
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [SOURCE_W-1:0]        source;
    logic signed [LATENCY_W-1:0] latency;    // 1/16 ns
    logic [GEN_W-1:0]           gen;         // order or receive generation
    logic [GEN_W-1:0]           start_gen;   // tick or transmit generation
    logic                       step;        // epochs differ
    logic                       start_locked;
    logic                       end_locked;
    logic [PORT_W-1:0]          start_port;
    logic [PORT_W-1:0]          end_port;
    logic [TAG_W-1:0]           start_tag;
    logic [TAG_W-1:0]           end_tag;
    logic [SEQ_W-1:0]           seq;         // probe sequence number
    gsb_ts_t                    end_ts;      // order or receive SOF
  } gsb_sample_t;

  typedef struct packed {
    gsb_hist_kind_e               kind;
    logic                         bank;
    logic [INTERVAL_W-1:0]        interval;
    logic [HIST_W-1:0]            hist;
    logic [GEN_W-1:0]             gen;
    logic signed [LATENCY_W-1:0]  value;
  } gsb_hist_req_t;

  typedef struct packed {
    logic [RING_W-1:0]     ring;
    logic [INTERVAL_W-1:0] interval;
    gsb_sample_t           sample;
  } gsb_dma_req_t;

  typedef logic [RECORD_W-1:0] gsb_record_t;

  // --------------------------------------------------------------------------
  // Register bus and commit
  // --------------------------------------------------------------------------

  // A request is held until its response; the unit answers within
  // REG_TIMEOUT cycles with a one-cycle ready.
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } gsb_reg_req_t;

  typedef struct packed {
    logic                  ready;
    logic                  error;
    logic [REG_DATA_W-1:0] rdata;
  } gsb_reg_rsp_t;

  // Register ports of the control unit's fan-out
  typedef enum int unsigned {
    REGP_TIME      = 0,
    REGP_PORT0     = 1,   // ports 0..7 at REGP_PORT0 + port
    REGP_CLASSIFY  = 9,
    REGP_CORR      = 10,
    REGP_ROUTER    = 11,
    REGP_HIST      = 12,  // BLK_HIST and BLK_HIST_BINS
    REGP_PROBE_GEN = 13,
    REGP_PROBE_CHK = 14,
    REGP_DMA       = 15,
    REGP_COUNT     = 16
  } gsb_regp_e;

  localparam int unsigned PORT_REG_LSB = 10;  // 1 KiB of BLK_PORT per port

  typedef struct packed {
    logic             valid;  // one cycle at acceptance
    logic [GEN_W-1:0] gen;    // new generation
    logic             map_swap;
  } gsb_commit_t;

  // Interrupt sources, one-cycle events from the units
  typedef struct packed {
    logic dma_ring;        // a ring's moderation count or timer fired
    logic probe_event;     // a PRBS lane gained or lost lock
    logic commit_done;     // classifier copied the committed rule set
    logic hist_swap;       // a bank froze
    logic quantile_ready;  // scan of the frozen bank finished
    logic lock_change;     // a replica gained or lost lock
    logic time_event;      // PPS capture, step or rate change applied
    logic table_full;      // an insert found no free way
    logic error;           // an error counter moved
  } gsb_irq_src_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic logic [SLOT_W-1:0] gen_slot(logic [GEN_W-1:0] gen);
    /* verilator lint_off UNUSEDSIGNAL */  // only the slot bits are needed
    logic [GEN_W-1:0] whole;
    /* verilator lint_on UNUSEDSIGNAL */
    whole = gen;
    return whole[SLOT_W-1:0];
  endfunction

  // Serial-number "a is older than b" on the generation counter
  function automatic logic gen_older(logic [GEN_W-1:0] a, logic [GEN_W-1:0] b);
    logic [GEN_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[GEN_W-1];
  endfunction

  function automatic logic [TICK_TIME_W-1:0] time16(gsb_time_t t);
    /* verilator lint_off UNUSEDSIGNAL */  // a window of the time is taken
    gsb_time_t whole;
    /* verilator lint_on UNUSEDSIGNAL */
    whole = t;
    return whole[TIME_FRAC_W-4+:TICK_TIME_W];
  endfunction

endpackage
