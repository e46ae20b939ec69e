// ============================================================================
// gsb_control.sv : control netlist behind its RTL ports
// ============================================================================

module gsb_control
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [ AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    input  logic [  REG_DATA_W-1:0] s_axil_wdata,
    input  logic [REG_DATA_W/8-1:0] s_axil_wstrb,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    output logic [             1:0] s_axil_bresp,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    input  logic [ AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,
    output logic [  REG_DATA_W-1:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,

    // Register bus fan-out
    output reg_req_t reg_req[REGP_COUNT],
    input  reg_rsp_t reg_rsp[REGP_COUNT],

    // Commit and drain
    output gsb_commit_t                 commit,
    output logic        [    GEN_W-1:0] generation,
    input  logic                        barrier_done,
    output logic                        barrier_pending,
    input  logic        [NUM_SLOTS-1:0] slot_busy,
    input  logic                        scan_busy,
    output logic        [    GEN_W-1:0] live_floor,
    output logic                        map_queued,

    // Interrupts
    input  gsb_irq_src_t irq_src,
    output logic         irq
);

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  initial begin
    if (CFG != `GSB_NETLIST_CFG) $fatal(1, "control netlist was synthesized at another size");
  end

  // --------------------------------------------------------------------------
  // Unpacked arrays as netlist vectors
  // --------------------------------------------------------------------------

  // Synthesis lays element 0 of an unpacked array in the top bits, which is
  // the order of a left-to-right stream.
  logic [$bits(reg_req)-1:0] reg_req_bits;
  logic [$bits(reg_rsp)-1:0] reg_rsp_bits;

  assign {>>{reg_req}} = reg_req_bits;
  assign reg_rsp_bits  = {>>{reg_rsp}};

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  gsb_control_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .reg_req        (reg_req_bits),
      .reg_rsp        (reg_rsp_bits),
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

endmodule
