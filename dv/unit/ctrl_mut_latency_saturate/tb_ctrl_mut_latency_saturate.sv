// ============================================================================
// tb_ctrl_mut_latency_saturate.sv : commit latency registers near saturation
// ============================================================================

module tb_ctrl_mut_latency_saturate;

  import gsb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LATENCY_LIMIT = 32'hFFFF;
  localparam int BARRIER_DELAY = 40;

  // Holds around the point where the latency reaches LATENCY_LIMIT
  localparam int HOLD_CYCLES[5] = '{0, 65400, 65495, 65530, 80000};

  localparam logic [1:0] OKAY = 2'b00;

  localparam logic [19:0] REG_COMMIT = 20'h00010;
  localparam logic [19:0] REG_LATENCY = 20'h0001C;
  localparam logic [19:0] REG_LATENCY_MAX = 20'h00020;
  localparam logic [19:0] REG_CONTROL = 20'h00024;
  localparam logic [19:0] REG_COMMIT_COUNT = 20'h00028;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1.0 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  logic                           awvalid = 1'b0;
  logic                           awready;
  logic         [AXIL_ADDR_W-1:0] awaddr = '0;
  logic                           wvalid = 1'b0;
  logic                           wready;
  logic         [ REG_DATA_W-1:0] wdata = '0;
  logic                           bvalid;
  logic         [            1:0] bresp;
  logic                           arvalid = 1'b0;
  logic                           arready;
  logic         [AXIL_ADDR_W-1:0] araddr = '0;
  logic                           rvalid;
  logic         [ REG_DATA_W-1:0] rdata;
  logic         [            1:0] rresp;

  gsb_reg_req_t                   reg_req             [REGP_COUNT];
  gsb_reg_rsp_t                   reg_rsp             [REGP_COUNT];
  gsb_commit_t                    commit;
  logic         [      GEN_W-1:0] generation;
  logic                           barrier_done = 1'b0;
  logic                           barrier_pending;
  logic         [  NUM_SLOTS-1:0] slot_busy = '0;
  logic         [      GEN_W-1:0] live_floor;
  logic                           irq;

  initial for (int p = 0; p < REGP_COUNT; p++) reg_rsp[p] = '0;

  gsb_control #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_awaddr  (awaddr),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (4'hF),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (1'b1),
      .s_axil_bresp   (bresp),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_araddr  (araddr),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (1'b1),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit         (commit),
      .generation     (generation),
      .barrier_done   (barrier_done),
      .barrier_pending(barrier_pending),
      .slot_busy      (slot_busy),
      .scan_busy      (1'b0),
      .live_floor     (live_floor),
      .irq_src        ('0),
      .irq            (irq)
  );

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  // --------------------------------------------------------------------------
  // Classifier barrier model
  // --------------------------------------------------------------------------

  // Every accepted commit completes its barrier a fixed time after T_c
  int accepted_cycle[$];
  int barrier_due[$];

  always @(negedge clk) begin
    barrier_done <= 1'b0;
    if (rst_n) begin
      if (commit.valid) begin
        accepted_cycle.push_back(cycle);
        barrier_due.push_back(cycle + COMMIT_LEAD + BARRIER_DELAY);
      end
      if (barrier_due.size() > 0 && cycle >= barrier_due[0]) begin
        void'(barrier_due.pop_front());
        barrier_done <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // AXI4-Lite driver
  // --------------------------------------------------------------------------

  task automatic axi_write(input logic [19:0] address, input logic [31:0] data,
                           output logic [1:0] resp, output int handshake_cycle);
    bit aw_done = 0;
    bit w_done = 0;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = address;
    wvalid  = 1'b1;
    wdata   = data;
    while (!(aw_done && w_done)) begin
      bit aw_fire;
      bit w_fire;
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      if ((aw_fire || aw_done) && (w_fire || w_done)) handshake_cycle = cycle;
      @(negedge clk);
      if (aw_fire) begin
        awvalid = 1'b0;
        aw_done = 1;
      end
      if (w_fire) begin
        wvalid = 1'b0;
        w_done = 1;
      end
    end
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
  endtask

  task automatic read_reg(logic [19:0] address, output logic [31:0] data);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = address;
    while (!(arvalid && arready)) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    data = rdata;
    check(rresp == OKAY, $sformatf("read %05h failed", address));
    @(negedge clk);
  endtask

  task automatic write_reg(logic [19:0] address, logic [31:0] data);
    logic [1:0] resp;
    int         handshake_cycle;
    axi_write(address, data, resp, handshake_cycle);
    check(resp == OKAY, $sformatf("write %05h failed", address));
  endtask

  // Commit held by busy slots for hold cycles; returns the measured latency
  task automatic held_commit(int hold, output int measured);
    logic [1:0] resp;
    int         handshake_cycle;
    int         accepted_before;
    accepted_before = accepted_cycle.size();
    slot_busy = (hold > 0) ? '1 : '0;
    axi_write(REG_COMMIT, 32'h1, resp, handshake_cycle);
    check(resp == OKAY, "commit write failed");
    repeat (hold) @(negedge clk);
    if (hold > 0) begin
      check(accepted_cycle.size() == accepted_before, "commit accepted with every slot busy");
    end
    slot_busy = '0;
    while (!(accepted_cycle.size() > accepted_before)) @(negedge clk);
    measured = accepted_cycle[accepted_before] - handshake_cycle + COMMIT_LEAD;
    while (barrier_due.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    int          measured;
    int          expected;
    int          expected_max;
    logic [31:0] data;

    expected_max = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Latency and maximum against the saturating model
    foreach (HOLD_CYCLES[i]) begin
      held_commit(HOLD_CYCLES[i], measured);
      expected = (measured > LATENCY_LIMIT) ? LATENCY_LIMIT : measured;
      if (expected > expected_max) expected_max = expected;
      read_reg(REG_LATENCY, data);
      check(data == 32'(expected), $sformatf(
            "hold %0d: latency %0d, measured %0d, expected %0d",
            HOLD_CYCLES[i],
            data,
            measured,
            expected
            ));
      read_reg(REG_LATENCY_MAX, data);
      check(data == 32'(expected_max), $sformatf(
            "hold %0d: latency max %0d, expected %0d", HOLD_CYCLES[i], data, expected_max));
      $display("hold %0d: measured latency %0d, register %0d", HOLD_CYCLES[i], measured, expected);
    end
    check(expected_max == LATENCY_LIMIT, "no commit reached saturation");

    // Clear, then a short commit sets a fresh maximum
    read_reg(REG_COMMIT_COUNT, data);
    check(data == 32'(accepted_cycle.size()), $sformatf("commit count %0d", data));
    write_reg(REG_CONTROL, 32'h1);
    read_reg(REG_LATENCY_MAX, data);
    check(data == 32'h0, $sformatf("latency max %0d after clear", data));
    held_commit(0, measured);
    read_reg(REG_LATENCY_MAX, data);
    check(data == 32'(measured), $sformatf(
          "latency max %0d after clear, measured %0d", data, measured));
    read_reg(REG_LATENCY, data);
    check(data == 32'(measured), $sformatf("latency %0d after clear, measured %0d", data, measured
          ));

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
