// ============================================================================
// gsb_tb_if.sv : XGMII and AXI4-Lite testbench interfaces
// ============================================================================

interface gsb_xgmii_if (
    input logic clk
);
  logic        rst_n;
  logic [63:0] rxd = {8{8'h07}};
  logic [ 7:0] rxc = 8'hFF;
  logic [63:0] txd;
  logic [ 7:0] txc;
endinterface

interface gsb_axil_if (
    input logic clk
);
  logic        awvalid = 1'b0;
  logic        awready;
  logic [19:0] awaddr = '0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [31:0] wdata = '0;
  logic        bvalid;
  logic        bready = 1'b1;
  logic [ 1:0] bresp;
  logic        arvalid = 1'b0;
  logic        arready;
  logic [19:0] araddr = '0;
  logic        rvalid;
  logic        rready = 1'b1;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface
