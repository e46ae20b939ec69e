// ============================================================================
// gsb_commit.sv : commit queue, generation, drain floor and barriers
// ============================================================================

module gsb_commit
  import gsb_pkg::*;
#(
    parameter  int AGE_W       = 16,
    parameter  int SCAN_SETTLE = 16,
    localparam int BARRIER_W   = 2,
    localparam int SETTLE_W    = $clog2(SCAN_SETTLE + 1)
) (
    input logic clk,
    input logic rst_n,

    // Requests from the register file
    input logic             request,
    input logic [AGE_W-1:0] request_age,
    input logic             map_write,
    input logic             clear,

    // Drain and scan state
    input logic [NUM_SLOTS-1:0] slot_busy,
    input logic                 scan_busy,
    input logic                 barrier_done,

    // Commit
    output gsb_commit_t             commit,
    output logic        [GEN_W-1:0] generation,
    output logic        [GEN_W-1:0] live_floor,
    output logic                    barrier_pending,
    output logic                    hold_shadow,

    // Status
    output logic                  queued,
    output logic                  held_slot,
    output logic                  held_scan,
    output logic                  map_dirty,
    output logic                  map_queued,
    output logic [ BARRIER_W-1:0] barrier_count,
    output logic [     AGE_W-1:0] latency_last,
    output logic [     AGE_W-1:0] latency_max,
    output logic [REG_DATA_W-1:0] commit_count
);

  localparam logic [GEN_W-1:0] MAX_LIVE_SPAN = GEN_W'(NUM_SLOTS - 2);

  logic                         queued_q;
  logic        [     AGE_W-1:0] wait_q;
  logic                         map_dirty_q;
  gsb_commit_t                  commit_q;
  logic        [     GEN_W-1:0] generation_q;
  logic        [     GEN_W-1:0] floor_q;
  logic        [ BARRIER_W-1:0] barriers_q;
  logic                         split_q;
  logic        [     GEN_W-1:0] split_gen_q;
  logic        [  SETTLE_W-1:0] settle_q;
  logic        [     AGE_W-1:0] latency_q;
  logic        [     AGE_W-1:0] latency_max_q;
  logic                         latency_fresh_q;
  logic        [REG_DATA_W-1:0] count_q;

  logic                         want;
  logic        [     AGE_W-1:0] elapsed;
  logic        [     GEN_W-1:0] live_span;
  logic                         slot_free;
  logic                         map_hold;
  logic                         accept;
  logic                         floor_advance;
  logic        [       AGE_W:0] latency_sum;
  logic        [     AGE_W-1:0] latency_new;

  // --------------------------------------------------------------------------
  // Acceptance
  // --------------------------------------------------------------------------

  // The slot of G + 1 is the slot of G - 3, free once the floor has passed it
  assign live_span   = generation_q - floor_q;
  // The slot must also read idle now: the router marks it busy while it
  // issues a bank swap of its own
  assign slot_free   = (live_span <= MAX_LIVE_SPAN) && !slot_busy[gen_slot(generation_q+1'b1)];
  assign map_hold    = scan_busy || split_q || (settle_q != '0);
  assign want        = queued_q || request;
  // A request in the cycle of a commit pulse waits one cycle in the queue,
  // so that two pulses never come back to back
  assign accept      = want && slot_free && !(map_dirty_q && map_hold) && !commit_q.valid;

  assign elapsed     = queued_q ? wait_q : request_age;
  assign latency_sum = {1'b0, elapsed} + (AGE_W + 1)'(COMMIT_LEAD + 1);
  assign latency_new = latency_sum[AGE_W] ? '1 : latency_sum[AGE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= 1'b0;
      wait_q   <= '0;
    end else begin
      if (accept) begin
        queued_q <= 1'b0;
      end else if (request && !queued_q) begin
        queued_q <= 1'b1;
        wait_q   <= (request_age == '1) ? request_age : request_age + 1'b1;
      end else if (queued_q && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Generation and commit pulse
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q     <= '0;
      generation_q <= '0;
      map_dirty_q  <= 1'b0;
    end else begin
      commit_q.valid    <= accept;
      commit_q.gen      <= accept ? generation_q + 1'b1 : commit_q.gen;
      commit_q.map_swap <= accept && map_dirty_q;
      if (accept) begin
        generation_q <= generation_q + 1'b1;
        map_dirty_q  <= 1'b0;
      end else if (map_write) begin
        map_dirty_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Classifier barriers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barriers_q <= '0;
    end else if (accept && !(barrier_done && barriers_q != '0)) begin
      barriers_q <= barriers_q + 1'b1;
    end else if (!accept && barrier_done && barriers_q != '0) begin
      barriers_q <= barriers_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Drain floor
  // --------------------------------------------------------------------------

  // Generation F has drained once the barrier of F + 1 is done (fewer
  // outstanding barriers than live generations above F) and no unit holds
  // an item of its slot. At most four generations are live, so the slot
  // bits of F name F alone.
  assign floor_advance = (live_span > GEN_W'(barriers_q)) && !slot_busy[gen_slot(floor_q)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q <= '0;
    end else if (floor_advance) begin
      floor_q <= floor_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Map-swap split tracking
  // --------------------------------------------------------------------------

  // The router freezes the old bank once the floor reaches the swap
  // generation. The scanner reports busy a few cycles after that freeze, so
  // map commits wait SCAN_SETTLE cycles more.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q     <= 1'b0;
      split_gen_q <= '0;
      settle_q    <= '0;
    end else begin
      if (accept && map_dirty_q) begin
        split_q     <= 1'b1;
        split_gen_q <= generation_q + 1'b1;
      end else if (split_q && !gen_older(floor_q, split_gen_q)) begin
        split_q  <= 1'b0;
        settle_q <= SETTLE_W'(SCAN_SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Latency and count
  // --------------------------------------------------------------------------

  // The maximum is updated a cycle after acceptance to keep the add and the
  // compare in separate stages. A commit accepted with a clear counts after
  // it, because its latency reaches the cleared maximum a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_q       <= '0;
      latency_fresh_q <= 1'b0;
      latency_max_q   <= '0;
      count_q         <= '0;
    end else begin
      latency_fresh_q <= accept;
      if (accept) begin
        latency_q <= latency_new;
      end
      if (clear) begin
        latency_max_q <= '0;
        count_q       <= REG_DATA_W'(accept);
      end else begin
        if (latency_fresh_q && latency_q > latency_max_q) begin
          latency_max_q <= latency_q;
        end
        if (accept && count_q != '1) begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign commit          = commit_q;
  assign generation      = generation_q;
  assign live_floor      = floor_q;
  assign barrier_pending = (barriers_q != '0);
  assign hold_shadow     = queued_q || (barriers_q != '0);
  assign queued          = queued_q;
  assign held_slot       = queued_q && !slot_free;
  assign held_scan       = queued_q && map_dirty_q && map_hold;
  assign map_dirty       = map_dirty_q;
  assign map_queued      = queued_q && map_dirty_q;
  assign barrier_count   = barriers_q;
  assign latency_last    = latency_q;
  assign latency_max     = latency_max_q;
  assign commit_count    = count_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_commit_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_q.valid |=> !commit_q.valid);

  a_commit_gen_current :
  assert property (@(posedge clk) disable iff (!rst_n) commit_q.valid |-> commit_q.gen == generation_q);

  a_barriers_within_span :
  assert property (@(posedge clk) disable iff (!rst_n) GEN_W'(barriers_q) <= live_span);

  a_span_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) live_span <= GEN_W'(NUM_SLOTS - 1));

  a_barrier_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_done |-> barriers_q != '0);

  a_commit_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit_q.valid |-> !slot_busy[gen_slot(
      commit_q.gen
  )]);

  a_map_queued_no_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) map_queued |-> !commit_q.valid);

  a_map_queued_ends_in_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_queued |=> map_queued || (commit_q.valid && commit_q.map_swap));

  a_shadow_held_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_pending |-> hold_shadow);
`endif

endmodule
