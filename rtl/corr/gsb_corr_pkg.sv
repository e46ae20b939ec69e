// ============================================================================
// gsb_corr_pkg.sv : correlator internal types and functions
// ============================================================================

package gsb_corr_pkg;

  import gsb_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  // A PENDING entry older than this (64 ns units) lost its verdict. It covers
  // the longest frame, a chain of waiting orders and the guard.
  localparam int unsigned STALE64 = 2 * GUARD64;
  localparam int unsigned REL_W = 28;  // saturated tick time offset
  localparam int unsigned RETRY_SLOTS = 4;  // waiting order commits per port
  localparam int unsigned RETRY_W = 2;
  localparam int unsigned STASH_IDX_W = 5;
  localparam int unsigned EVENT_W = 6;
  localparam int unsigned NUM_SUB = 1 << SUBARRAY_W;
  localparam int unsigned RING_SEQ_W = 12;  // ring sequence number of a frame
  localparam int unsigned MARK_TAG_W = 7;  // tag bits that index the tick marks
  localparam int unsigned FIT_LEFT = 0;  // places of a pending slot's tick
  localparam int unsigned FIT_RIGHT = 1;
  localparam int unsigned FIT_STASH = 2;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  typedef struct packed {
    gsb_tbl_op_t           op;
    gsb_ts_t               ts;          // order SOF, reported as end_ts
    logic [RING_IDX_W-1:0] ring_index;
    logic [RETRY_W-1:0]    retry_slot;
  } corr_req_t;

  typedef struct packed {
    gsb_entry_state_e            state;
    logic                        matched;
    logic [KEY_W-1:LEFT_IDX_LSB] key;
    logic [GROUP_W-1:0]          group;
    logic [GEN_W-1:0]            gen;
    logic [ENTRY_TIME_W-1:0]     tick_time;
    logic [EPOCH_W-1:0]          epoch;
    logic                        locked;
    logic [PORT_W-1:0]           port;
    logic [TAG_W-1:0]            tag;
    logic [DEADLINE_W-1:0]       deadline;
  } corr_stash_entry_t;

  // Stored tick as seen by the selection tree and the sample
  typedef struct packed {
    logic                    pending;
    logic                    not_after;  // tick time not after the operation time
    logic                    matched;
    logic [GEN_W-1:0]        gen;
    logic [ENTRY_TIME_W-1:0] tick_time;
    logic [EPOCH_W-1:0]      epoch;
    logic                    locked;
    logic [PORT_W-1:0]       port;
    logic [TAG_W-1:0]        tag;
  } corr_tick_t;

  // Slot of the selection tree: a stored tick, or a tick that an operation
  // ahead may still write. For such a pending slot, fits gives the places
  // where its key compares equal to the operation's (left way, right way,
  // stash), because the insert has not yet chosen one.
  typedef struct packed {
    corr_tick_t tick;
    logic [2:0] fits;
  } corr_slot_t;

  // Operation fields that a result carries to the rings and the sample. The
  // key, deadline, settings and tick time stay behind, because no consumer
  // reads them and the tick time is a part of ts.u.
  typedef struct packed {
    gsb_op_e            op;
    logic [PORT_W-1:0]  port;
    logic [GROUP_W-1:0] group;
    logic [GEN_W-1:0]   gen;
    logic [TAG_W-1:0]   tag;
  } corr_rsp_op_t;

  typedef struct packed {
    corr_rsp_op_t          op;
    gsb_ts_t               ts;
    logic [RING_IDX_W-1:0] ring_index;
    logic [RETRY_W-1:0]    retry_slot;
  } corr_rsp_req_t;

  // A waited-for tick is tick.port, tick.tag and tick.tick_time
  typedef struct packed {
    corr_rsp_req_t req;
    logic          wait_valid;
    logic          sample_valid;
    corr_tick_t    tick;
  } corr_rsp_t;

  // Last tick pushed into a ring under one value of the low tag bits
  typedef struct packed {
    logic [TAG_W-1:MARK_TAG_W] tag_high;
    logic [ENTRY_TIME_W-1:0]   tick_time;
    logic [RING_SEQ_W-1:0]     seq;
  } corr_tick_mark_t;

  // A waited-for tick as a ring records it: by its sequence number in the
  // ring of its port when named is set, else by its tick time. A sequence
  // number replaces only the low bits of the tick time.
  typedef struct packed {
    logic [PORT_W-1:0]       port;
    logic                    named;
    logic [ENTRY_TIME_W-1:0] mark;
  } corr_wait_t;

  // Lookup or order commit result as the rings take it
  typedef struct packed {
    logic [RING_IDX_W-1:0] ring_index;
    logic [RETRY_W-1:0]    retry_slot;
    logic                  wait_valid;
    corr_wait_t            tick;
  } corr_ring_rsp_t;

  // Conditional write of one stash entry, applied only if the entry still
  // holds the tick (port, tag, state) the operation saw
  typedef struct packed {
    logic                   valid;
    logic [STASH_IDX_W-1:0] index;
    logic [PORT_W-1:0]      port;
    logic [TAG_W-1:0]       tag;
    gsb_entry_state_e       expect_state;
    gsb_entry_state_e       state;
    logic                   matched;
  } corr_stash_write_t;

  typedef struct packed {
    logic               operation;
    logic               unmatched;
    logic               table_full;
    logic               duplicate;
    logic               repeated;
    logic               retract;
    logic               waited;
    logic [EVENT_W-1:0] expired;
    logic [EVENT_W-1:0] stale;
  } corr_events_t;

  typedef struct packed {
    logic                  is_order;
    logic [KEY_W-1:0]      key;
    logic [GROUP_W-1:0]    group;
    logic [GEN_W-1:0]      gen;
    gsb_ts_t               ts;
    logic [TAG_W-1:0]      tag;
    logic [GEN_W-1:0]      first_valid_gen;
    logic                  policy_first;
    logic [DEADLINE_W-1:0] deadline;
  } corr_ring_entry_t;

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------

  // 64 ns units from 1/16 ns, a part select of the argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DEADLINE_W-1:0] time64(logic [TICK_TIME_W-1:0] t16);
    return t16[10+:DEADLINE_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Serial compare: deadline has passed at time x (both 64 ns units)
  function automatic logic passed64(logic [DEADLINE_W-1:0] x, logic [DEADLINE_W-1:0] deadline);
    logic [DEADLINE_W-1:0] diff;
    diff = x - deadline;
    return !diff[DEADLINE_W-1];
  endfunction

  function automatic corr_rsp_req_t rsp_req_of(corr_req_t req);
    corr_rsp_req_t result;
    result.op.op      = req.op.op;
    result.op.port    = req.op.port;
    result.op.group   = req.op.group;
    result.op.gen     = req.op.gen;
    result.op.tag     = req.op.tag;
    result.ts         = req.ts;
    result.ring_index = req.ring_index;
    result.retry_slot = req.retry_slot;
    return result;
  endfunction

  function automatic int unsigned tree_count(int unsigned n, int unsigned level);
    int unsigned count;
    count = n;
    for (int unsigned i = 0; i < level; i++) count = (count + 3) / 4;
    return count;
  endfunction

  function automatic int unsigned tree_levels(int unsigned n);
    int unsigned count;
    int unsigned levels;
    count  = n;
    levels = 0;
    while (count > 1 || levels == 0) begin
      count  = (count + 3) / 4;
      levels = levels + 1;
    end
    return levels;
  endfunction

  // Tick that an insert or tick commit writes, as the selection sees it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic corr_tick_t pending_tick(gsb_tbl_op_t op);
    corr_tick_t tick;
    tick           = '0;
    tick.pending   = op.op == OP_INSERT;
    tick.gen       = op.gen;
    tick.tick_time = op.time16[ENTRY_TIME_W-1:0];
    tick.epoch     = op.epoch;
    tick.locked    = op.locked;
    tick.port      = op.port;
    tick.tag       = op.tag;
    return tick;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
