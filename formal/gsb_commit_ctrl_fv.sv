// ============================================================================
// gsb_commit_ctrl_fv.sv : formal harness for commit acceptance and drain
// ============================================================================

module gsb_commit_ctrl_fv
  import gsb_pkg::*;
(
    input logic                 clk,
    input logic                 request,
    input logic [         15:0] request_age,
    input logic                 map_write,
    input logic                 clear,
    input logic [NUM_SLOTS-1:0] slot_busy,
    input logic                 scan_busy,
    input logic                 barrier_done
);

  // The solver starts in reset for three cycles, then runs free
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_n = reset_count_q == 2'd3;

  gsb_commit_t                  commit;
  logic        [     GEN_W-1:0] generation;
  logic        [     GEN_W-1:0] live_floor;
  logic                         barrier_pending;
  logic                         hold_shadow;
  logic                         queued;
  logic                         held_slot;
  logic                         held_scan;
  logic                         map_dirty;
  logic                         map_queued;
  logic        [           1:0] barrier_count;
  logic        [          15:0] latency_last;
  logic        [          15:0] latency_max;
  logic        [REG_DATA_W-1:0] commit_count;

  gsb_commit u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .request        (request),
      .request_age    (request_age),
      .map_write      (map_write),
      .clear          (clear),
      .slot_busy      (slot_busy),
      .scan_busy      (scan_busy),
      .barrier_done   (barrier_done),
      .commit         (commit),
      .generation     (generation),
      .live_floor     (live_floor),
      .barrier_pending(barrier_pending),
      .hold_shadow    (hold_shadow),
      .queued         (queued),
      .held_slot      (held_slot),
      .held_scan      (held_scan),
      .map_dirty      (map_dirty),
      .map_queued     (map_queued),
      .barrier_count  (barrier_count),
      .latency_last   (latency_last),
      .latency_max    (latency_max),
      .commit_count   (commit_count)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  // A generation gains items only until the barrier of its successor is
  // done, so a slot may turn busy only for a generation in [G - barriers, G].
  // The new generation of a commit gains none in the commit cycle itself,
  // because its frames start at T_c.
  logic [NUM_SLOTS-1:0] slot_busy_q;
  logic [NUM_SLOTS-1:0] producible;
  logic                 rise_ok;

  always_ff @(posedge clk) begin
    slot_busy_q <= rst_n ? slot_busy : '0;
  end

  always_comb begin
    producible = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (k <= int'(barrier_count) && !(k == 0 && commit.valid)) begin
        producible[gen_slot(generation-GEN_W'(k))] = 1'b1;
      end
    end
    // The router may also mark the slot of G + 1 busy while it issues a swap
    producible[gen_slot(generation+1'b1)] = 1'b1;
    rise_ok = ((slot_busy & ~slot_busy_q) & ~producible) == '0;
  end

  always_comb begin
    if (rst_n) begin
      assume (rise_ok);
      assume (!barrier_done || barrier_pending);
    end else begin
      assume (slot_busy == '0);
      assume (!barrier_done);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Generations older than the floor that share no slot with a live one
  logic [ GEN_W-1:0] live_span;
  logic              floor_ok;
  logic [SLOT_W-1:0] drained_slot;
  logic [SLOT_W-1:0] next_slot;

  assign next_slot = gen_slot(generation + 1'b1);

  assign live_span = generation - live_floor;

  always_comb begin
    floor_ok = 1'b1;
    for (int k = 1; k < NUM_SLOTS; k++) begin
      drained_slot = gen_slot(live_floor - GEN_W'(k));
      if (GEN_W'(k) + live_span < GEN_W'(NUM_SLOTS) && slot_busy[drained_slot] &&
          drained_slot != next_slot) begin
        floor_ok = 1'b0;
      end
    end
  end

  // Atomicity: a commit never overwrites a slot with items in flight
  a_commit_slot_free :
  assert property (@(posedge clk) !rst_n || !commit.valid || !slot_busy[gen_slot(commit.gen)]);

  // Every generation below the floor has drained
  a_floor_drained :
  assert property (@(posedge clk) !rst_n || floor_ok);

  a_span_bounded :
  assert property (@(posedge clk) !rst_n || live_span < GEN_W'(NUM_SLOTS));

  a_barriers_bounded :
  assert property (@(posedge clk) !rst_n || GEN_W'(barrier_count) <= live_span);

  // Shadow writes stay held while a barrier is pending
  a_shadow_held :
  assert property (@(posedge clk) !rst_n || !barrier_pending || hold_shadow);

  // The router relies on these two: no commit pulse while a map commit is
  // queued, and the queued level ends only in the map-swap pulse
  logic map_queued_q;

  always_ff @(posedge clk) begin
    map_queued_q <= rst_n && map_queued;
  end

  a_map_queued_no_pulse :
  assert property (@(posedge clk) !rst_n || !map_queued || !commit.valid);

  a_map_queued_ends_in_swap :
  assert property (@(posedge clk) !rst_n || !map_queued_q || map_queued ||
                   (commit.valid && commit.map_swap));

  // Reachability: a full set of outstanding barriers, and a fourth commit after a drain
  c_three_barriers :
  cover property (@(posedge clk) rst_n && barrier_count == 2'd3);

  c_map_commit_after_wait :
  cover property (@(posedge clk) rst_n && map_queued_q && !map_queued);

  c_fourth_commit :
  cover property (@(posedge clk) rst_n && commit.valid && commit.gen == 8'd4 && live_floor == 8'd1);

endmodule
