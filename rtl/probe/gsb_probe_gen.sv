// ============================================================================
// gsb_probe_gen.sv : eight-lane probe frame generator
// ============================================================================

module gsb_probe_gen
  import gsb_pkg::*;
  import gsb_probe_gen_pkg::*;
#(
    parameter  gsb_cfg_t    CFG       = GSB_CFG_FULL,
    parameter  type         reg_req_t = gsb_reg_req_t,
    parameter  type         reg_rsp_t = gsb_reg_rsp_t,
    localparam int unsigned NP        = CFG.num_ports
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    /* verilator lint_off UNUSEDSIGNAL */  // map_swap concerns the router only
    input gsb_commit_t             commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [GEN_W-1:0] generation,

    input logic [NP-1:0] port_in_reset,

    output logic          ptx_valid[NP],
    output gsb_ptx_word_t ptx_word [NP],
    input  logic          ptx_ready[NP],

    output logic [NUM_SLOTS-1:0] busy_slot
);

  // --------------------------------------------------------------------------
  // Registers and slots
  // --------------------------------------------------------------------------
  gsb_probe_lane_cfg_t                 slot_cfg        [NUM_SLOTS] [NP];
  logic                [         15:0] ethertype;
  logic                [       NP-1:0] lane_busy;
  logic                [       NP-1:0] frame_done;
  logic                [       NP-1:0] frame_abandoned;
  logic                [    SEQ_W-1:0] next_sequence   [       NP];
  logic                [NUM_SLOTS-1:0] lane_busy_slot  [       NP];
  logic                [    GEN_W-1:0] generation_q;

  gsb_probe_gen_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .NUM_LANES(NP)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit_valid   (commit.valid),
      .commit_gen     (commit.gen),
      .slot_cfg       (slot_cfg),
      .ethertype      (ethertype),
      .lane_busy      (lane_busy),
      .frame_done     (frame_done),
      .frame_abandoned(frame_abandoned),
      .next_sequence  (next_sequence)
  );

  // The new generation is visible in the cycle of commit.valid, but its slot
  // is written only at the end of that cycle, so lanes follow one cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= '0;
    end else begin
      generation_q <= generation;
    end
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < NP; i++) begin : g_lane
    gsb_probe_lane_cfg_t lane_slots[NUM_SLOTS];

    for (genvar n = 0; n < NUM_SLOTS; n++) begin : g_slot
      assign lane_slots[n] = slot_cfg[n][i];
    end

    gsb_probe_gen_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .slot_cfg       (lane_slots),
        .current_slot   (gen_slot(generation_q)),
        .ethertype      (ethertype),
        .port_in_reset  (port_in_reset[i]),
        .ptx_valid      (ptx_valid[i]),
        .ptx_word       (ptx_word[i]),
        .ptx_ready      (ptx_ready[i]),
        .busy_slot      (lane_busy_slot[i]),
        .busy           (lane_busy[i]),
        .frame_done     (frame_done[i]),
        .frame_abandoned(frame_abandoned[i]),
        .next_sequence  (next_sequence[i])
    );
  end

  always_comb begin
    busy_slot = '0;
    for (int i = 0; i < NP; i++) begin
      busy_slot |= lane_busy_slot[i];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_commit_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> !busy_slot[gen_slot(
      commit.gen
  )]);
`endif

endmodule
