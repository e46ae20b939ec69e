// ============================================================================
// tb_gate_reset.sv : netlist reset release from unknown state
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;

`ifndef GSB_GATE_PORTS
`define GSB_GATE_PORTS 8
`endif

`ifdef GSB_GATE_UNITS
  localparam integer NP          = 1;
  localparam [8*5-1:0] SCOPE     = "units";
`else
  localparam integer NP          = 8;
  localparam [8*5-1:0] SCOPE     = "top";
`endif
  localparam real    CORE_HALF   = 1.0417;
  localparam real    PORT_HALF   = 1.28;
  localparam integer HOLD_CYCLES = 16;
  localparam integer IDLE_CYCLES = 150;
  localparam integer MIN_KNOWN   = 100;

  localparam integer CORE_OUTPUTS = 10;

  // --------------------------------------------------------------------------
  // Clocks
  // --------------------------------------------------------------------------

  reg          clk_core;
  reg [NP-1:0] clk_port;

  initial begin
    clk_core = 1'b0;
    #0.3;
    forever #(CORE_HALF) clk_core = ~clk_core;
  end

  // Each port runs at its own ppm offset so the edges walk past the core
  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_clock
      real half;
      initial begin
        half        = PORT_HALF * (1.0 + (p - 3.5) * 25.0e-6);
        clk_port[p] = 1'b0;
        #(0.1 + 0.13 * p);
        forever #(half) clk_port[p] = ~clk_port[p];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Design with idle inputs
  // --------------------------------------------------------------------------

  reg             rst_core_n;
  reg  [  NP-1:0] rst_port_n;

  wire [NP*64-1:0] xgmii_txd;
  wire [ NP*8-1:0] xgmii_txc;
  wire             s_axil_awready;
  wire             s_axil_wready;
  wire             s_axil_bvalid;
  wire [      1:0] s_axil_bresp;
  wire             s_axil_arready;
  wire             s_axil_rvalid;
  wire [     31:0] s_axil_rdata;
  wire [      1:0] s_axil_rresp;
  wire             m_axi_awvalid;
  wire [      1:0] m_axi_awid;
  wire [     63:0] m_axi_awaddr;
  wire [      7:0] m_axi_awlen;
  wire [      2:0] m_axi_awsize;
  wire [      1:0] m_axi_awburst;
  wire             m_axi_wvalid;
  wire [    127:0] m_axi_wdata;
  wire [     15:0] m_axi_wstrb;
  wire             m_axi_wlast;
  wire             m_axi_bready;
  wire             irq;
  wire             pps_out;

`ifdef GSB_GATE_UNITS
  // Units that drive the watched outputs, each on its own with every input
  // from another unit held at zero
  wire [63:0] port_txd;
  wire [ 7:0] port_txc;

  assign xgmii_txd = port_txd;
  assign xgmii_txc = port_txc;

  gsb_control u_control (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .s_axil_awvalid (1'b0),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (20'h0),
      .s_axil_wvalid  (1'b0),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (32'h0),
      .s_axil_wstrb   (4'h0),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (1'b1),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (1'b0),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (20'h0),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (1'b1),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .irq            (irq),
      .reg_req        (),
      .reg_rsp        (544'h0),
      .commit         (),
      .live_floor     (),
      .map_queued     (),
      .barrier_done   (1'b0),
      .barrier_pending(),
      .generation     (),
      .scan_busy      (1'b0),
      .slot_busy      (4'h0),
      .irq_src        (9'h0)
  );

  gsb_dma u_dma (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (2'b00),
      .m_axi_bresp  (2'b00),
      .reg_req      (54'h0),
      .reg_rsp      (),
      .wall_offset  (320'h0),
      .dma_valid    (1'b0),
      .dma_req      (211'h0),
      .irq_src      ()
  );

  gsb_time_base u_time_base (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .pps_in         (1'b0),
      .pps_out        (pps_out),
      .reg_req        (54'h0),
      .reg_rsp        (),
      .commit         (10'h0),
      .now            (),
      .wall_offset    (),
      .barrier_pending(1'b0),
      .generation     (8'h0),
      .tc_valid       (),
      .tc_msg         (),
      .tc_ready       ({`GSB_GATE_PORTS{1'b1}}),
      .port_in_reset  ({`GSB_GATE_PORTS{1'b0}}),
      .port_unsynced  (),
      .irq_src        ()
  );

  gsb_port_0 u_port (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .clk_port     (clk_port[0]),
      .rst_port_n   (rst_port_n[0]),
      .xgmii_rxd    ({8{8'h07}}),
      .xgmii_rxc    (8'hFF),
      .xgmii_txd    (port_txd),
      .xgmii_txc    (port_txc),
      .reg_req      (54'h0),
      .reg_rsp      (),
      .tc_valid     (1'b0),
      .tc_msg       (136'h0),
      .tc_ready     (),
      .win_valid    (),
      .win          (),
      .win_ready    (1'b1),
      .vrd_valid    (),
      .vrd          (),
      .vrd_ready    (1'b1),
      .pword_valid  (),
      .pword        (),
      .ptx_valid    (1'b0),
      .ptx_word     (70'h0),
      .ptx_ready    (),
      .port_in_reset(),
      .locked       (),
      .lock_change  (),
      .error_event  (),
      .busy_slot    ()
  );
`else
  gsb_top dut (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .clk_port      (clk_port),
      .rst_port_n    (rst_port_n),
      .xgmii_rxd     ({(NP * 8) {8'h07}}),
      .xgmii_rxc     ({(NP * 8) {1'b1}}),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (20'h0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (32'h0),
      .s_axil_wstrb  (4'h0),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (20'h0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (2'b00),
      .m_axi_bresp   (2'b00),
      .irq           (irq),
      .pps_in        (1'b0),
      .pps_out       (pps_out)
  );
`endif

  // --------------------------------------------------------------------------
  // Watched outputs
  // --------------------------------------------------------------------------

  wire [CORE_OUTPUTS-1:0] core_out = {
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    irq,
    pps_out
  };

  function [8*16-1:0] core_name(input integer index);
    case (index)
      9:       core_name = "m_axi_awvalid";
      8:       core_name = "m_axi_wvalid";
      7:       core_name = "m_axi_bready";
      6:       core_name = "s_axil_awready";
      5:       core_name = "s_axil_wready";
      4:       core_name = "s_axil_arready";
      3:       core_name = "s_axil_bvalid";
      2:       core_name = "s_axil_rvalid";
      1:       core_name = "irq";
      default: core_name = "pps_out";
    endcase
  endfunction

  function integer unknown_bits(input [511:0] value);
    integer b;
    begin
      unknown_bits = 0;
      for (b = 0; b < 512; b = b + 1) begin
        if (value[b] === 1'bx || value[b] === 1'bz) unknown_bits = unknown_bits + 1;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checkers
  // --------------------------------------------------------------------------

  // Cycle 1 is the first rising edge after the domain's reset input rises.
  // Every output is sampled half a cycle after each edge.
  reg     core_released;
  integer core_cycle;
  integer core_first_x [CORE_OUTPUTS];
  integer core_known   [CORE_OUTPUTS];
  integer i;

  initial begin
    core_released = 1'b0;
    core_cycle    = 0;
    for (i = 0; i < CORE_OUTPUTS; i = i + 1) begin
      core_first_x[i] = 0;
      core_known[i]   = 0;
    end
  end

  always @(posedge clk_core) if (core_released) core_cycle <= core_cycle + 1;

  always @(negedge clk_core) begin : core_check
    integer k;
    if (core_released && core_cycle > 0) begin
      for (k = 0; k < CORE_OUTPUTS; k = k + 1) begin
        if (core_out[k] === 1'bx || core_out[k] === 1'bz) begin
          if (core_first_x[k] == 0) core_first_x[k] = core_cycle;
        end else if (core_first_x[k] == 0) begin
          core_known[k] = core_cycle;
        end
      end
    end
  end

  reg     [NP-1:0] port_released;
  integer          port_cycle   [NP];
  integer          port_first_x [NP];
  integer          port_known   [NP];

  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port_check
      initial begin
        port_released[p] = 1'b0;
        port_cycle[p]    = 0;
        port_first_x[p]  = 0;
        port_known[p]    = 0;
      end

      always @(posedge clk_port[p]) if (port_released[p]) port_cycle[p] <= port_cycle[p] + 1;

      always @(negedge clk_port[p]) begin
        if (port_released[p] && port_cycle[p] > 0) begin
          if (^xgmii_txc[p*8+:8] === 1'bx) begin
            if (port_first_x[p] == 0) port_first_x[p] = port_cycle[p];
          end else if (port_first_x[p] == 0) begin
            port_known[p] = port_cycle[p];
          end
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Reset sequences
  // --------------------------------------------------------------------------

  task release_core;
    begin
      @(negedge clk_core);
      rst_core_n    = 1'b1;
      core_released = 1'b1;
    end
  endtask

  task release_port(input integer index);
    begin
      @(negedge clk_port[index]);
      rst_port_n[index]    = 1'b1;
      port_released[index] = 1'b1;
    end
  endtask

  // Together: every reset rises in one instant, between clock edges
  task sequence_together;
    begin
      #(2.0 * CORE_HALF * HOLD_CYCLES + 0.7);
      rst_core_n    = 1'b1;
      rst_port_n    = {NP{1'b1}};
      core_released = 1'b1;
      port_released = {NP{1'b1}};
    end
  endtask

  // Staggered: the lower half of the ports leaves reset before the core, the
  // upper half after it, each in its own later cycle
  task sequence_staggered;
    integer k;
    begin
      #(2.0 * CORE_HALF * HOLD_CYCLES);
      for (k = 0; k < NP / 2; k = k + 1) begin
        release_port(k);
        #(2.0 * PORT_HALF * (7 + 3 * k));
      end
      release_core;
      for (k = NP / 2; k < NP; k = k + 1) begin
        #(2.0 * CORE_HALF * (5 + 4 * k));
        release_port(k);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  reg     [8*12-1:0] order;
  integer            failures;
  integer            k;

  initial begin
    rst_core_n = 1'b0;
    rst_port_n = {NP{1'b0}};
    failures   = 0;
    if (!$value$plusargs("order=%s", order)) order = "together";

    if (order == "together") sequence_together;
    else if (order == "staggered") sequence_staggered;
    else begin
      $display("FAIL %0s unknown order %0s", SCOPE, order);
      $finish;
    end

    // Idle until the last domain released has run its full window
    #(2.0 * PORT_HALF * (IDLE_CYCLES + 2));

    for (k = CORE_OUTPUTS - 1; k >= 0; k = k - 1) begin
      if (core_first_x[k] != 0) begin
        $display("FAIL %0s %0s %0s unknown at core cycle %0d after reset release", SCOPE,
                 order, core_name(k), core_first_x[k]);
        failures = failures + 1;
      end else if (core_known[k] < MIN_KNOWN) begin
        $display("FAIL %0s %0s %0s sampled for only %0d core cycles", SCOPE, order,
                 core_name(k), core_known[k]);
        failures = failures + 1;
      end else begin
        $display("PASS %0s %0s %0s known for core cycles 1 to %0d", SCOPE, order,
                 core_name(k), core_known[k]);
      end
    end
    for (k = 0; k < NP; k = k + 1) begin
      if (port_first_x[k] != 0) begin
        $display("FAIL %0s %0s xgmii_txc[%0d] unknown at port cycle %0d after reset release",
                 SCOPE, order, k, port_first_x[k]);
        failures = failures + 1;
      end else if (port_known[k] < MIN_KNOWN) begin
        $display("FAIL %0s %0s xgmii_txc[%0d] sampled for only %0d port cycles", SCOPE, order,
                 k, port_known[k]);
        failures = failures + 1;
      end else begin
        $display("PASS %0s %0s xgmii_txc[%0d] known for port cycles 1 to %0d", SCOPE, order,
                 k, port_known[k]);
      end
    end

    // Data outputs may stay unknown while idle. Their unknown bits show the
    // run started from X.
    $display("INFO %0s %0s unknown data bits: m_axi_wdata %0d, s_axil_rdata %0d, xgmii_txd %0d",
             SCOPE, order, unknown_bits(m_axi_wdata), unknown_bits(s_axil_rdata),
             unknown_bits(xgmii_txd));

    if (failures == 0) $display("X-START %0s %0s PASSED", SCOPE, order);
    else $display("X-START %0s %0s FAILED (%0d checks)", SCOPE, order, failures);
    $finish;
  end

endmodule
