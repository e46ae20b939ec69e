// ============================================================================
// gsb_io_if.sv : AXI4 write-channel testbench interface
// ============================================================================

interface gsb_axi_wr_if #(
    parameter int ID_W   = 2,
    parameter int ADDR_W = 64,
    parameter int DATA_W = 128
) (
    input logic clk
);
  logic                rst_n;

  // Write address
  logic                awvalid;
  logic                awready = 1'b0;
  logic [    ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;

  // Write data
  logic                wvalid;
  logic                wready = 1'b0;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;

  // Write response
  logic                bvalid = 1'b0;
  logic                bready;
  logic [    ID_W-1:0] bid = '0;
  logic [         1:0] bresp = 2'b00;
endinterface
