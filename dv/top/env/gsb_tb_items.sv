// ============================================================================
// gsb_tb_items.sv : observed items and model records
// ============================================================================

localparam int NUM_PORTS_TB = 8;
localparam int COMMIT_BOUND_CYCLES = 64;

// ----------------------------------------------------------------------------
// Channel observations
// ----------------------------------------------------------------------------

typedef struct {
  realtime   t;
  gsb_desc_t d;
} desc_obs_t;

typedef struct {
  realtime      t;
  gsb_verdict_t v;
} vrd_obs_t;

typedef struct {
  realtime     t;
  gsb_sample_t s;
} smp_obs_t;

typedef struct {
  realtime       t;
  gsb_hist_req_t h;
} hist_obs_t;

typedef struct {
  realtime t;
  int      gen;
  bit      map_swap;
} commit_obs_t;

// ----------------------------------------------------------------------------
// Time and generation windows
// ----------------------------------------------------------------------------

// A frame starting inside a commit window may carry either generation
typedef struct {
  realtime start;
  realtime stop;
  int      gen;
} window_t;

typedef struct {
  real u_apply;
  int  epoch;
} step_t;

// Ticks and orders of uncertain fate around a port reset
typedef struct {
  int      port;
  realtime start;
  realtime stop;
} reset_window_t;

// ----------------------------------------------------------------------------
// Correlation records
// ----------------------------------------------------------------------------

typedef enum int {
  OUT_NONE,
  OUT_SAMPLE,
  OUT_UNMATCHED,
  OUT_REPEAT,
  OUT_EITHER
} outcome_e;

class tick_cluster;
  gsb_frame survivor;
  gsb_frame members                               [$];
  longint   deadline;
  int       matched;  // 0 clear, 1 set, 2 unknown
  bit       all_match;
  int       samples_seen;
  int       first_match_samples;
  bit       must_match;
  bit       uncertain;
  gsb_frame last_order;
endclass

class order_exp;
  gsb_frame    tick_seen;
  gsb_frame    order;
  outcome_e    outcome;
  tick_cluster cluster;
  tick_cluster alternatives [$];
  int          samples_seen;
endclass

class hist_acc;
  longint        counts    [512];
  longint        count;
  int            min_value;
  int            max_value;
  logic   [63:0] sum;
  logic   [95:0] sumsq;
  int            gens      [  $];

  function new();
    foreach (counts[i]) counts[i] = 0;
    count = 0;
    sum   = '0;
    sumsq = '0;
  endfunction
endclass

typedef struct {
  int     unmatched;
  int     expired;
  int     table_full;
  int     duplicates;
  int     repeats;
  int     retracts;
  int     stale;
  longint samples;
} corr_counts_t;
