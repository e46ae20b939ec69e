// ============================================================================
// gsb_corr_stash.sv : per-bank overflow stash in flops
// ============================================================================

module gsb_corr_stash
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter  gsb_cfg_t    CFG = GSB_CFG_FULL,
    localparam int unsigned NS  = CFG.stash_depth,
    localparam int unsigned SCW = $clog2(NS + 1)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic              [DEADLINE_W-1:0] now64,
    output corr_stash_entry_t                  entries    [NS],
    output corr_stash_entry_t                  entries_next[NS],
    output logic              [STASH_IDX_W-1:0] alloc_index,
    output logic                               alloc_ready,
    input  corr_stash_write_t                  write_a,
    input  corr_stash_write_t                  write_b,
    input  logic                               alloc_valid,
    input  corr_stash_entry_t                  alloc_entry,
    output logic              [       SCW-1:0] count,
    output logic              [   EVENT_W-1:0] expired,
    output logic              [   EVENT_W-1:0] stale
);

  corr_stash_entry_t          entry_q      [NS];
  logic              [NS-1:0] written;
  logic              [NS-1:0] changed_q;
  logic              [NS-1:0] apply;
  logic              [NS-1:0] reclaim_q;
  logic              [NS-1:0] stale_q;
  logic              [NS-1:0] free_now;
  logic              [NS-1:0] alloc_onehot;
  logic              [NS-1:0] hit_a;
  logic              [NS-1:0] hit_b;

  // --------------------------------------------------------------------------
  // Conditional writes and allocation
  // --------------------------------------------------------------------------

  // Only the identity fields of the entry are compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic write_hits(corr_stash_write_t w, corr_stash_entry_t e,
                                      int unsigned index);
    return w.valid && (32'(w.index) == index) && (e.state == w.expect_state) &&
           (e.port == w.port) && (e.tag == w.tag);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int j = 0; j < NS; j++) begin
      hit_a[j]    = write_hits(write_a, entry_q[j], j);
      hit_b[j]    = write_hits(write_b, entry_q[j], j);
      free_now[j] = (entry_q[j].state != ENTRY_PENDING) && (entry_q[j].state != ENTRY_VALID);
    end
    alloc_onehot = '0;
    alloc_index  = '0;
    for (int j = NS - 1; j >= 0; j--) begin
      if (free_now[j]) begin
        alloc_onehot = NS'(1) << j;
        alloc_index  = STASH_IDX_W'(j);
      end
    end
    alloc_ready = free_now != '0;
    if (!alloc_valid) alloc_onehot = '0;
    written = hit_a | hit_b | alloc_onehot;
  end

  // --------------------------------------------------------------------------
  // Reclaim
  // --------------------------------------------------------------------------

  // Flags are taken one cycle before they are applied. An entry written in
  // either cycle keeps its state and is looked at again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_q <= '0;
      stale_q   <= '0;
      changed_q <= '0;
    end else begin
      changed_q <= written | apply;
      for (int j = 0; j < NS; j++) begin
        reclaim_q[j] <= (entry_q[j].state == ENTRY_VALID) && passed64(
            now64, entry_q[j].deadline
        ) && passed64(
            now64, entry_q[j].deadline + DEADLINE_W'(GUARD64)
        );
        stale_q[j] <= (entry_q[j].state == ENTRY_PENDING) && passed64(
            now64, time64(TICK_TIME_W'(entry_q[j].tick_time)) + DEADLINE_W'(STALE64)
        );
      end
    end
  end

  always_comb begin
    expired = '0;
    stale   = '0;
    for (int j = 0; j < NS; j++) begin
      apply[j] = (reclaim_q[j] || stale_q[j]) && !changed_q[j] && !written[j];
      if (apply[j] && reclaim_q[j] && !entry_q[j].matched) expired += 1'b1;
      if (apply[j] && stale_q[j]) stale += 1'b1;
    end
  end

  always_comb begin
    for (int j = 0; j < NS; j++) begin
      entries_next[j] = entry_q[j];
      if (alloc_onehot[j]) begin
        entries_next[j] = alloc_entry;
      end else if (hit_a[j] || hit_b[j]) begin
        entries_next[j].state   = hit_b[j] ? write_b.state : write_a.state;
        entries_next[j].matched = hit_b[j] ? write_b.matched : write_a.matched;
      end else if (apply[j]) begin
        entries_next[j].state = ENTRY_FREE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < NS; j++) entry_q[j] <= '0;
    end else begin
      entry_q <= entries_next;
    end
  end

  always_comb begin
    count = '0;
    for (int j = 0; j < NS; j++) begin
      if (!free_now[j]) count += 1'b1;
    end
  end

  assign entries = entry_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_writes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_a.valid && write_b.valid |-> write_a.index != write_b.index);

  a_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_a.valid |-> 32'(write_a.index) < NS);
`endif

endmodule
