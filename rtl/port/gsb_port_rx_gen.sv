// ============================================================================
// gsb_port_rx_gen.sv : pending commits and frame generation
// ============================================================================

module gsb_port_rx_gen
  import gsb_pkg::*;
#(
    localparam int unsigned MARKS_W = $clog2(NUM_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Time/control messages
    input  logic                  commit_valid,
    input  logic      [GEN_W-1:0] commit_gen,
    input  gsb_time_t             commit_time,
    output logic                  commit_ready,
    input  logic                  sync_valid,
    input  logic      [GEN_W-1:0] sync_gen,
    output logic                  synced,

    // SOF time of the item entering stage f, and replica time for T_c
    input gsb_time_t sof_time_e,
    input gsb_time_t now_time_b,

    // Frame at the push stage
    output logic [  GEN_W-1:0] frame_gen,
    output logic [MARKS_W-1:0] frame_marks,
    input  logic               start_taken,

    // Marker for the next pending generation
    output logic             marker_due,
    output logic [GEN_W-1:0] marker_gen,
    input  logic             marker_taken
);

  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned PENDING_W = $clog2(NUM_SLOTS + 1);

  // --------------------------------------------------------------------------
  // Pending commits, one per settings slot
  // --------------------------------------------------------------------------
  // Pending generations are always current+1 up to current+pending_count, and
  // their T_c rise with the generation, so the number of T_c at or before a
  // SOF is the number of generations that frame advances.
  logic      [    GEN_W-1:0] current_gen_q;
  logic      [PENDING_W-1:0] pending_count_q;
  logic      [NUM_SLOTS-1:0] slot_valid_q;
  gsb_time_t                 slot_time_q     [NUM_SLOTS];
  logic                      synced_q;
  logic      [NUM_SLOTS-1:0] slot_load;
  logic      [NUM_SLOTS-1:0] slot_clear;
  logic      [PENDING_W-1:0] consume_count;
  logic      [   SLOT_W-1:0] next_slot;

  assign commit_ready  = pending_count_q != PENDING_W'(NUM_SLOTS);
  assign synced        = synced_q;
  assign next_slot     = gen_slot(current_gen_q + 1'b1);

  assign consume_count = start_taken ? PENDING_W'(frame_marks) : PENDING_W'(marker_taken);

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic [SLOT_W-1:0] distance;
      // Slot s holds generation current + distance + 1
      distance      = SLOT_W'(s) - next_slot;
      slot_load[s]  = commit_valid && gen_slot(commit_gen) == SLOT_W'(s);
      slot_clear[s] = PENDING_W'(distance) < consume_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_gen_q   <= '0;
      pending_count_q <= '0;
      slot_valid_q    <= '0;
      synced_q        <= 1'b0;
    end else if (sync_valid) begin
      current_gen_q   <= sync_gen;
      pending_count_q <= '0;
      slot_valid_q    <= '0;
      synced_q        <= 1'b1;
    end else begin
      current_gen_q   <= current_gen_q + GEN_W'(consume_count);
      pending_count_q <= pending_count_q + PENDING_W'(commit_valid) - consume_count;
      slot_valid_q    <= (slot_valid_q & ~slot_clear) | slot_load;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_load[s]) begin
        slot_time_q[s] <= commit_time;
      end
    end
  end

  // --------------------------------------------------------------------------
  // SOF against every T_c: halves in stage f, combined into stage g
  // --------------------------------------------------------------------------
  // A slot loaded or cleared while a compare is under way takes no part in it.
  // A START in stages e to g blocks the time-driven marker, so no slot is
  // cleared under a START compare.
  logic [NUM_SLOTS-1:0] sof_ok_f;
  logic [NUM_SLOTS-1:0] sof_high_gt_f;
  logic [NUM_SLOTS-1:0] sof_high_eq_f;
  logic [NUM_SLOTS-1:0] sof_low_ge_f;
  logic [NUM_SLOTS-1:0] sof_reached_g;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_ok_f      <= '0;
      sof_reached_g <= '0;
    end else begin
      sof_ok_f <= slot_valid_q & ~slot_load & ~slot_clear;
      sof_reached_g <= sof_ok_f & slot_valid_q & ~slot_clear &
                       (sof_high_gt_f | (sof_high_eq_f & sof_low_ge_f));
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      sof_high_gt_f[s] <= sof_time_e[TIME_W-1:HALF_W] > slot_time_q[s][TIME_W-1:HALF_W];
      sof_high_eq_f[s] <= sof_time_e[TIME_W-1:HALF_W] == slot_time_q[s][TIME_W-1:HALF_W];
      sof_low_ge_f[s]  <= sof_time_e[HALF_W-1:0] >= slot_time_q[s][HALF_W-1:0];
    end
  end

  always_comb begin
    frame_marks = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      frame_marks = frame_marks + MARKS_W'(sof_reached_g[s] && slot_valid_q[s]);
    end
  end

  assign frame_gen = current_gen_q + GEN_W'(frame_marks);

  // --------------------------------------------------------------------------
  // Replica time against every T_c, for markers between frames
  // --------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] reach_ok_q;
  logic [NUM_SLOTS-1:0] reach_high_gt_q;
  logic [NUM_SLOTS-1:0] reach_high_eq_q;
  logic [NUM_SLOTS-1:0] reach_low_ge_q;
  logic [NUM_SLOTS-1:0] reached_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_ok_q <= '0;
      reached_q  <= '0;
    end else begin
      reach_ok_q <= slot_valid_q & ~slot_load & ~slot_clear;
      reached_q  <= reach_ok_q & slot_valid_q & ~slot_clear &
                    (reach_high_gt_q | (reach_high_eq_q & reach_low_ge_q));
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      reach_high_gt_q[s] <= now_time_b[TIME_W-1:HALF_W] > slot_time_q[s][TIME_W-1:HALF_W];
      reach_high_eq_q[s] <= now_time_b[TIME_W-1:HALF_W] == slot_time_q[s][TIME_W-1:HALF_W];
      reach_low_ge_q[s]  <= now_time_b[HALF_W-1:0] >= slot_time_q[s][HALF_W-1:0];
    end
  end

  // Before the first SYNC there is no time to compare, so markers go at once
  assign marker_due = slot_valid_q[next_slot] && (reached_q[next_slot] || !synced_q);
  assign marker_gen = current_gen_q + 1'b1;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_commit_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> commit_ready);

  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !sync_valid |->
      commit_gen == current_gen_q + GEN_W'(pending_count_q) + 1'b1);

  a_pending_count :
  assert property (@(posedge clk) disable iff (!rst_n) PENDING_W'($countones(
      slot_valid_q
  )) == pending_count_q);

  a_marks_are_pending :
  assert property (@(posedge clk) disable iff (!rst_n) PENDING_W'(frame_marks) <= pending_count_q);

  a_one_consumer :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_taken && marker_taken));

  a_marker_only_due :
  assert property (@(posedge clk) disable iff (!rst_n) marker_taken |-> marker_due);
`endif

endmodule
