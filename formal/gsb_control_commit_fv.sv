// ============================================================================
// gsb_control_commit_fv.sv : formal harness, commits through the register bus
// ============================================================================

module gsb_control_commit_fv
  import gsb_pkg::*;
(
    input logic clk,

    // AXI4-Lite master, free
    input logic                   awvalid,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic [ REG_DATA_W-1:0] wdata,
    input logic                   bready,
    input logic                   arvalid,
    input logic [AXIL_ADDR_W-1:0] araddr,
    input logic                   rready,

    // Units, free
    input logic         [REGP_COUNT-1:0] unit_ready,
    input logic         [REGP_COUNT-1:0] unit_error,
    input logic         [REG_DATA_W-1:0] unit_rdata,
    input logic         [ NUM_SLOTS-1:0] slot_busy,
    input logic                          scan_busy,
    input logic                          barrier_done,
    input gsb_irq_src_t                  irq_src
);

  // The solver starts in reset for three cycles, then runs free
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_n = reset_count_q == 2'd3;

  // --------------------------------------------------------------------------
  // Control unit
  // --------------------------------------------------------------------------

  gsb_reg_req_t                  reg_req         [REGP_COUNT];
  gsb_reg_rsp_t                  reg_rsp         [REGP_COUNT];
  logic                          awready;
  logic                          wready;
  logic                          bvalid;
  logic         [           1:0] bresp;
  logic                          arready;
  logic                          rvalid;
  logic         [REG_DATA_W-1:0] rdata;
  logic         [           1:0] rresp;
  gsb_commit_t                   commit;
  logic         [     GEN_W-1:0] generation;
  logic                          barrier_pending;
  logic         [     GEN_W-1:0] live_floor;
  logic                          map_queued;
  logic                          irq;

  always_comb begin
    for (int i = 0; i < REGP_COUNT; i++) begin
      reg_rsp[i].ready = unit_ready[i];
      reg_rsp[i].error = unit_error[i];
      reg_rsp[i].rdata = unit_rdata;
    end
  end

  gsb_control #(
      .CFG      (GSB_CFG_SMALL),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_awaddr  (awaddr),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   ('1),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (bready),
      .s_axil_bresp   (bresp),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_araddr  (araddr),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (rready),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit         (commit),
      .generation     (generation),
      .barrier_done   (barrier_done),
      .barrier_pending(barrier_pending),
      .slot_busy      (slot_busy),
      .scan_busy      (scan_busy),
      .live_floor     (live_floor),
      .map_queued     (map_queued),
      .irq_src        (irq_src),
      .irq            (irq)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  // The classifier completes a barrier only for a commit accepted in an
  // earlier cycle, as counted by the checker in the control unit
  always_comb begin
    if (rst_n) begin
      assume (!barrier_done || (u_ctrl.check_barriers_q != 3'd0));
    end else begin
      assume (!barrier_done);
    end
  end

  // --------------------------------------------------------------------------
  // Helper invariants of the commit queue
  // --------------------------------------------------------------------------

  logic [GEN_W-1:0] live_span;

  assign live_span = generation - live_floor;

  a_span_bounded :
  assert property (@(posedge clk) !rst_n || live_span < GEN_W'(NUM_SLOTS));

  a_barriers_bounded :
  assert property (@(posedge clk) !rst_n || GEN_W'(u_ctrl.barrier_count) <= live_span);

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------

  logic shadow_address;
  logic commit_accept;
  logic commit_answer;
  logic held_seen_q;
  logic pulse_q;

  assign shadow_address = awaddr[SHADOW_BIT];
  assign commit_accept  = u_ctrl.u_commit.accept;
  assign commit_answer  = u_ctrl.check_commit_answer;

  // A shadow write whose issue was held by a commit
  logic held_now;

  assign held_now = u_ctrl.u_axil_slave.aw_full_q && u_ctrl.u_axil_slave.w_full_q &&
      u_ctrl.u_axil_slave.aw_addr_q[SHADOW_BIT] && u_ctrl.hold_shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) held_seen_q <= 1'b0;
    else if (held_now) held_seen_q <= 1'b1;
  end

  // Shadow write handshake in the cycle a commit is accepted
  c_shadow_at_accept :
  cover property (@(posedge clk) rst_n && awvalid && awready && shadow_address && commit_accept);

  // Held shadow write reaching the bus after the barrier
  c_shadow_released :
  cover property (@(posedge clk) rst_n && held_seen_q && u_ctrl.check_shadow_write);

  // Second COMMIT write while one is queued
  c_commit_overrun :
  cover property (@(posedge clk) rst_n && commit_answer && u_ctrl.check_commit_waiting);

  // Second COMMIT write in the cycle the queued one is accepted
  c_overrun_at_accept :
  cover property (@(posedge clk) rst_n && commit_answer && u_ctrl.check_commit_waiting &&
                  commit_accept);

  // Map swap carried by a commit
  c_map_swap :
  cover property (@(posedge clk) rst_n && commit.valid && commit.map_swap);

  // Commit pulses never come in two consecutive cycles, also when a queued
  // commit is accepted in the cycle before the next COMMIT write issues
  always_ff @(posedge clk) begin
    if (!rst_n) pulse_q <= 1'b0;
    else pulse_q <= commit.valid;
  end

  a_commit_spaced :
  assert property (@(posedge clk) !(rst_n && commit.valid && pulse_q));

  // COMMIT write issued in the cycle of a commit pulse
  c_request_at_pulse :
  cover property (@(posedge clk) rst_n && commit.valid && u_ctrl.commit_request);

  // --------------------------------------------------------------------------
  // Unaligned accesses
  // --------------------------------------------------------------------------

  logic unaligned_request;

  always_comb begin
    unaligned_request = 1'b0;
    for (int i = 0; i < REGP_COUNT; i++) begin
      unaligned_request |= reg_req[i].valid && (reg_req[i].addr[1:0] != 2'b00);
    end
  end

  a_units_aligned :
  assert property (@(posedge clk) !rst_n || !unaligned_request);

  // Unaligned shadow write answered after a hold
  c_unaligned_after_hold :
  cover property (@(posedge clk) rst_n && held_seen_q && bvalid && (bresp == 2'b10) &&
                  u_ctrl.u_axil_slave.addr_q[SHADOW_BIT] && (u_ctrl.u_axil_slave.addr_q[1:0] != 2'b00));

endmodule
