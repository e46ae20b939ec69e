// ============================================================================
// gsb_dma.sv : record DMA netlist behind its RTL ports
// ============================================================================

module gsb_dma
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    input gsb_time_t wall_offset[2**EPOCH_W],

    input logic         dma_valid,
    input gsb_dma_req_t dma_req,

    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    output gsb_irq_src_t irq_src
);

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  initial begin
    if (CFG != `GSB_NETLIST_CFG) $fatal(1, "DMA netlist was synthesized at another size");
  end

  // --------------------------------------------------------------------------
  // Unpacked arrays as netlist vectors
  // --------------------------------------------------------------------------

  // Synthesis lays element 0 of an unpacked array in the top bits, which is
  // the order of a left-to-right stream.
  logic [$bits(wall_offset)-1:0] wall_offset_bits;

  assign wall_offset_bits = {>>{wall_offset}};

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  gsb_dma_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .wall_offset  (wall_offset_bits),
      .dma_valid    (dma_valid),
      .dma_req      (dma_req),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .irq_src      (irq_src)
  );

endmodule
