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

interface gsb_ctl_if (
    input logic       clk_core,
    input logic [7:0] clk_port
);
  logic         rst_core_n = 1'b0;
  logic   [7:0] rst_port_n = '0;
  logic         pps_in = 1'b0;
  logic         pps_out;
  logic         irq;
  longint       master_activity;
  logic         core_hold = 1'b0;
  longint       core_held_cycles = 0;
endinterface

interface gsb_chan_if (
    input logic clk,
    input logic rst_n
);
  import gsb_pkg::*;
  logic                desc_valid;
  logic                desc_ready;
  gsb_desc_t           desc;
  logic                verdict_valid;
  logic                verdict_ready;
  gsb_verdict_t        verdict;
  logic                sample_valid;
  logic                sample_ready;
  gsb_sample_t         sample;
  logic                hist_valid;
  gsb_hist_req_t       hist_req;
  logic                commit_valid;
  logic          [7:0] commit_gen;
  logic                commit_map_swap;
endinterface
