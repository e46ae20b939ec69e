// ============================================================================
// gsb_tb_coverage.sv : test plan cover points
// ============================================================================

typedef enum int {
  L3_SEEN_NONE,
  L3_SEEN_IPV4,
  L3_SEEN_IPV4_OPTIONS,
  L3_SEEN_IPV6
} l3_seen_e;

typedef enum int {
  L4_SEEN_NONE,
  L4_SEEN_UDP,
  L4_SEEN_TCP
} l4_seen_e;

typedef enum int {
  CLASS_TICK,
  CLASS_ORDER,
  CLASS_IGNORED,
  CLASS_DEMOTED
} class_seen_e;

typedef enum int {
  CORR_SAMPLE,
  CORR_UNMATCHED,
  CORR_EXPIRED,
  CORR_DUPLICATE,
  CORR_RETRACT,
  CORR_STASH,
  CORR_TABLE_FULL,
  CORR_REPEAT,
  CORR_WAIT
} corr_event_e;

class gsb_coverage;
  int          vlan_depth;
  int          shape;
  l3_seen_e    l3;
  l4_seen_e    l4;
  class_seen_e outcome;
  err_e        err;
  corr_event_e corr_event;
  bit          all_match;
  int          reset_domain;
  bit          pps_new_epoch;
  bit          swap_split;
  bit          step_flag;
  int          sweep_timer;
  bit          busy_port;
  bit          busy_classifier;
  bit          busy_correlator;
  bit          busy_router;
  bit          busy_histogram;
  bit          back_to_back;

  // Classification by header shape
  covergroup cg_frame;
    cp_vlan: coverpoint vlan_depth {bins depth[] = {[0 : 2]};}
    cp_l3: coverpoint l3 {
      bins kind[] = {L3_SEEN_NONE, L3_SEEN_IPV4, L3_SEEN_IPV4_OPTIONS, L3_SEEN_IPV6};
    }
    cp_l4: coverpoint l4 {bins kind[] = {L4_SEEN_NONE, L4_SEEN_UDP, L4_SEEN_TCP};}
    cp_outcome: coverpoint outcome {
      bins kind[] = {CLASS_TICK, CLASS_ORDER, CLASS_IGNORED, CLASS_DEMOTED};
    }
    cp_err: coverpoint err {
      bins kind[] = {ERR_NONE, ERR_FCS, ERR_RUNT, ERR_CODE, ERR_PREAMBLE, ERR_TRUNC};
    }
    x_outcome: cross cp_l3, cp_outcome;

    // Shape is 12 x VLAN depth + 3 x L3 + L4. Verilator ignores binsof in a
    // cross, so the three-way cross is one coverpoint and the shapes that the
    // parser cannot produce (L4 ports without an IP header) are ignore_bins.
    cp_shape: coverpoint shape {
      bins untagged[] = {0, [3 : 11]};
      bins one_tag[] = {12, [15 : 23]};
      bins two_tags[] = {24, [27 : 35]};
      ignore_bins l4_without_ip = {1, 2, 13, 14, 25, 26};
    }
  endgroup

  // Order outcomes under each policy, and the correlator events seen in its
  // counters
  covergroup cg_first_match;
    cp_outcome: coverpoint corr_event {bins kind[] = {CORR_SAMPLE, CORR_UNMATCHED, CORR_REPEAT};}
  endgroup

  covergroup cg_all_match;
    cp_outcome: coverpoint corr_event {bins kind[] = {CORR_SAMPLE, CORR_UNMATCHED};}
  endgroup

  covergroup cg_corr;
    cp_event: coverpoint corr_event {
      bins kind[] = {
        CORR_EXPIRED, CORR_DUPLICATE, CORR_RETRACT, CORR_STASH, CORR_TABLE_FULL, CORR_WAIT
      };
    }
  endgroup

  // Reset of each domain under traffic (8 is the core)
  covergroup cg_reset;
    cp_domain: coverpoint reset_domain {bins domain[] = {[0 : 8]};}
  endgroup

  covergroup cg_pps;
    cp_pps_step: coverpoint pps_new_epoch {bins old_epoch = {0}; bins new_epoch = {1};}
  endgroup

  covergroup cg_step;
    cp_step_flag: coverpoint step_flag {bins flagged = {1};}
  endgroup

  covergroup cg_swap;
    cp_split: coverpoint swap_split {bins inside_burst = {1};}
  endgroup

  // Order descriptor taken while the sweeper stands on its bucket pair. The
  // sweep position is an internal probe. Timer 63 at the descriptor edge is
  // the alignment at which the correlator unit test meets the sweep.
  covergroup cg_sweep;
    cp_timer: coverpoint sweep_timer {
      bins in_cycle = {63}; bins early[] = {[60 : 62]}; bins late[] = {[0 : 2]};
    }
  endgroup

  // Activity of each unit when a commit is accepted
  covergroup cg_commit;
    cp_port: coverpoint busy_port {bins busy = {1};}
    cp_classifier: coverpoint busy_classifier {bins busy = {1};}
    cp_correlator: coverpoint busy_correlator {bins busy = {1};}
    cp_router: coverpoint busy_router {bins busy = {1};}
    cp_histogram: coverpoint busy_histogram {bins busy = {1};}
    cp_back_to_back: coverpoint back_to_back {bins within_64 = {1};}
  endgroup

  function new();
    cg_frame = new();
    cg_corr = new();
    cg_first_match = new();
    cg_all_match = new();
    cg_reset = new();
    cg_pps = new();
    cg_step = new();
    cg_swap = new();
    cg_sweep = new();
    cg_commit = new();
  endfunction

  // Header shape read from the frame bytes, outcome from the model
  function void sample_frame(gsb_frame f);
    int tag0 = (f.data.size() > 13) ? {f.data[12], f.data[13]} : 0;
    int tag1 = (f.data.size() > 17) ? {f.data[16], f.data[17]} : 0;
    int l3_at = 14;
    int type_at = 12;
    int ethertype = 0;
    int proto = 0;
    vlan_depth = 0;
    if (tag0 == 'h8100 || tag0 == 'h88A8) begin
      vlan_depth = (tag1 == 'h8100 || tag1 == 'h88A8) ? 2 : 1;
      type_at = 12 + 4 * vlan_depth;
      l3_at = type_at + 2;
    end
    if (f.data.size() < l3_at + 10) return;
    ethertype = {f.data[type_at], f.data[type_at+1]};
    l3 = L3_SEEN_NONE;
    if (ethertype == 'h0800) begin
      l3 = ((f.data[l3_at] & 15) > 5) ? L3_SEEN_IPV4_OPTIONS : L3_SEEN_IPV4;
      proto = f.data[l3_at+9];
      // Fragments carry no L4 header
      if ((f.data[l3_at+6] & 'h1F) != 0 || f.data[l3_at+7] != 0) proto = -1;
    end else if (ethertype == 'h86DD) begin
      l3 = L3_SEEN_IPV6;
      proto = f.data[l3_at+6];
    end
    l4 = (l3 == L3_SEEN_NONE) ? L4_SEEN_NONE : (proto == 17) ? L4_SEEN_UDP :
        (proto == 6) ? L4_SEEN_TCP : L4_SEEN_NONE;
    shape = 12 * vlan_depth + 3 * int'(l3) + int'(l4);
    if (f.demoted) outcome = CLASS_DEMOTED;
    else if (f.role == int'(ROLE_TICK)) outcome = CLASS_TICK;
    else if (f.role == int'(ROLE_ORDER)) outcome = CLASS_ORDER;
    else outcome = CLASS_IGNORED;
    err = f.err;
    cg_frame.sample();
  endfunction

  function void sample_corr(corr_event_e event_kind, bit policy_all);
    corr_event = event_kind;
    all_match  = policy_all;
    if (event_kind == CORR_SAMPLE || event_kind == CORR_UNMATCHED || event_kind == CORR_REPEAT) begin
      if (policy_all) cg_all_match.sample();
      else cg_first_match.sample();
    end else cg_corr.sample();
  endfunction

  function void sample_reset(int domain);
    reset_domain = domain;
    cg_reset.sample();
  endfunction

  function void sample_pps_step(bit new_epoch);
    pps_new_epoch = new_epoch;
    cg_pps.sample();
  endfunction

  function void sample_step_flag();
    step_flag = 1;
    cg_step.sample();
  endfunction

  function void sample_swap_split();
    swap_split = 1;
    cg_swap.sample();
  endfunction

  function void sample_sweep(int timer);
    sweep_timer = timer;
    cg_sweep.sample();
  endfunction

  function void sample_commit(bit port, bit classifier, bit correlator, bit router, bit histogram,
                              bit close);
    busy_port       = port;
    busy_classifier = classifier;
    busy_correlator = correlator;
    busy_router     = router;
    busy_histogram  = histogram;
    back_to_back    = close;
    cg_commit.sample();
  endfunction
endclass
