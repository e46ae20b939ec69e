// ============================================================================
// gsb_io_coverage.sv : probe and record DMA cover points
// ============================================================================

// Every sample function takes counts that the caller has already compared
// with its model, so a bin is only hit by an outcome that was checked.

class gsb_probe_coverage;
  int     prbs_order;
  longint lock_gains;
  longint lock_losses;
  longint error_bits;
  longint misrouted;
  bit     relocked;
  longint lost;
  longint duplicates;
  longint reordered;
  longint late;

  // PRBS lane of one receive port
  covergroup cg_prbs_lane;
    cp_order: coverpoint prbs_order {bins order[] = {7, 15, 23, 31};}
    cp_lock: coverpoint lock_gains {bins locked = {[1 : $]};}
    cp_loss: coverpoint lock_losses {bins lost = {[1 : $]};}
    cp_relock: coverpoint relocked {bins relocked = {1};}
    cp_bit_errors: coverpoint error_bits {bins counted = {[1 : $]};}
    cp_misrouted: coverpoint misrouted {bins counted = {[1 : $]};}
  endgroup

  // Sequence tracking of one stream
  covergroup cg_stream;
    cp_lost: coverpoint lost {bins counted = {[1 : $]};}
    cp_duplicate: coverpoint duplicates {bins counted = {[1 : $]};}
    cp_reorder: coverpoint reordered {bins counted = {[1 : $]};}
    cp_late: coverpoint late {bins counted = {[1 : $]};}
  endgroup

  function new();
    cg_prbs_lane = new();
    cg_stream    = new();
  endfunction

  // A lane relocks when it gains lock again after a loss
  function void sample_lane(int order, longint gains, longint losses, longint bits,
                            longint frames_misrouted);
    prbs_order  = order;
    lock_gains  = gains;
    lock_losses = losses;
    error_bits  = bits;
    misrouted   = frames_misrouted;
    relocked    = gains >= 2 && losses >= 1;
    cg_prbs_lane.sample();
  endfunction

  function void sample_stream(longint stream_lost, longint stream_duplicates,
                              longint stream_reordered, longint stream_late);
    lost       = stream_lost;
    duplicates = stream_duplicates;
    reordered  = stream_reordered;
    late       = stream_late;
    cg_stream.sample();
  endfunction
endclass

class gsb_dma_coverage;
  longint written;
  longint drop_full;
  longint drop_staging;
  int     response;
  bit     flushed;
  bit     irq_by_count;
  bit     full_at_commit;
  int     outstanding_peak;

  // Record counters of one ring
  covergroup cg_ring;
    cp_written: coverpoint written {bins some = {[1 : $]};}
    cp_drop_full: coverpoint drop_full {bins counted = {[1 : $]};}
    cp_drop_staging: coverpoint drop_staging {bins counted = {[1 : $]};}
  endgroup

  // Write responses given by the memory model
  covergroup cg_response;
    cp_resp: coverpoint response {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
  endgroup

  // Only the flush timer issues a burst that stops short of a 256-byte
  // boundary
  covergroup cg_burst;
    cp_end: coverpoint flushed {bins to_boundary = {0}; bins flush_timer = {1};}
  endgroup

  covergroup cg_irq;
    cp_cause: coverpoint irq_by_count {bins by_timer = {0}; bins by_count = {1};}
  endgroup

  covergroup cg_commit;
    cp_ring_full: coverpoint full_at_commit {bins ring_full = {1};}
  endgroup

  // Bursts outstanding at the AXI4 ports, sampled at the end of a run
  covergroup cg_limit;
    cp_peak: coverpoint outstanding_peak {bins at_limit = {32};}
  endgroup

  function new();
    cg_ring     = new();
    cg_response = new();
    cg_burst    = new();
    cg_irq      = new();
    cg_commit   = new();
    cg_limit    = new();
  endfunction

  function void sample_ring(longint ring_written, longint ring_drop_full,
                            longint ring_drop_staging);
    written      = ring_written;
    drop_full    = ring_drop_full;
    drop_staging = ring_drop_staging;
    cg_ring.sample();
  endfunction

  function void sample_response(int bresp);
    response = bresp;
    cg_response.sample();
  endfunction

  function void sample_burst(longint address, int beats);
    flushed = ((address + 16 * longint'(beats)) % 256) != 0;
    cg_burst.sample();
  endfunction

  function void sample_irq(bit by_count);
    irq_by_count = by_count;
    cg_irq.sample();
  endfunction

  function void sample_commit_ring_full(bit full);
    full_at_commit = full;
    cg_commit.sample();
  endfunction

  function void sample_limit(int peak);
    outstanding_peak = peak;
    cg_limit.sample();
  endfunction
endclass
