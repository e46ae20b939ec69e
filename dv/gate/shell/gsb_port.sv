// ============================================================================
// gsb_port.sv : port 0 netlist among RTL ports
// ============================================================================

// The other ports run the port RTL under the module name gsb_port_rtl, which
// the netlist run gives it in a copy of the source.
module gsb_port
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t    CFG        = GSB_CFG_FULL,
    parameter int unsigned PORT_INDEX = 0,
    parameter type         reg_req_t  = gsb_reg_req_t,
    parameter type         reg_rsp_t  = gsb_reg_rsp_t
) (
    // Core clock and reset
    input logic clk_core,
    input logic rst_core_n,

    // Port clock and reset
    input logic clk_port,
    input logic rst_port_n,

    // XGMII
    input  logic [XGMII_DATA_W-1:0] xgmii_rxd,
    input  logic [XGMII_CTRL_W-1:0] xgmii_rxc,
    output logic [XGMII_DATA_W-1:0] xgmii_txd,
    output logic [XGMII_CTRL_W-1:0] xgmii_txc,

    // Register bus
    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    // Time/control messages from the time base
    input  logic        tc_valid,
    input  gsb_tc_msg_t tc_msg,
    output logic        tc_ready,

    // Windows, verdicts and probe words to the core
    output logic            win_valid,
    output gsb_window_t     win,
    input  logic            win_ready,
    output logic            vrd_valid,
    output gsb_verdict_t    vrd,
    input  logic            vrd_ready,
    output logic            pword_valid,
    output gsb_probe_word_t pword,

    // Probe transmit words
    input  logic          ptx_valid,
    input  gsb_ptx_word_t ptx_word,
    output logic          ptx_ready,

    // Status
    output logic                 port_in_reset,
    output logic                 locked,
    output logic                 lock_change,
    output logic                 error_event,
    output logic [NUM_SLOTS-1:0] busy_slot
);

  if (PORT_INDEX == 0) begin : g_netlist

    // ------------------------------------------------------------------------
    // Configuration check
    // ------------------------------------------------------------------------

    initial begin
      if (CFG != `GSB_NETLIST_CFG) $fatal(1, "port netlist was synthesized at another size");
    end

    // ------------------------------------------------------------------------
    // Netlist of port 0
    // ------------------------------------------------------------------------

    gsb_port_netlist u_netlist (
        .clk_core     (clk_core),
        .rst_core_n   (rst_core_n),
        .clk_port     (clk_port),
        .rst_port_n   (rst_port_n),
        .xgmii_rxd    (xgmii_rxd),
        .xgmii_rxc    (xgmii_rxc),
        .xgmii_txd    (xgmii_txd),
        .xgmii_txc    (xgmii_txc),
        .reg_req      (reg_req),
        .reg_rsp      (reg_rsp),
        .tc_valid     (tc_valid),
        .tc_msg       (tc_msg),
        .tc_ready     (tc_ready),
        .win_valid    (win_valid),
        .win          (win),
        .win_ready    (win_ready),
        .vrd_valid    (vrd_valid),
        .vrd          (vrd),
        .vrd_ready    (vrd_ready),
        .pword_valid  (pword_valid),
        .pword        (pword),
        .ptx_valid    (ptx_valid),
        .ptx_word     (ptx_word),
        .ptx_ready    (ptx_ready),
        .port_in_reset(port_in_reset),
        .locked       (locked),
        .lock_change  (lock_change),
        .error_event  (error_event),
        .busy_slot    (busy_slot)
    );

  end else begin : g_rtl

    // ------------------------------------------------------------------------
    // RTL of the other ports
    // ------------------------------------------------------------------------

    gsb_port_rtl #(
        .CFG       (CFG),
        .PORT_INDEX(PORT_INDEX),
        .reg_req_t (reg_req_t),
        .reg_rsp_t (reg_rsp_t)
    ) u_rtl (
        .clk_core     (clk_core),
        .rst_core_n   (rst_core_n),
        .clk_port     (clk_port),
        .rst_port_n   (rst_port_n),
        .xgmii_rxd    (xgmii_rxd),
        .xgmii_rxc    (xgmii_rxc),
        .xgmii_txd    (xgmii_txd),
        .xgmii_txc    (xgmii_txc),
        .reg_req      (reg_req),
        .reg_rsp      (reg_rsp),
        .tc_valid     (tc_valid),
        .tc_msg       (tc_msg),
        .tc_ready     (tc_ready),
        .win_valid    (win_valid),
        .win          (win),
        .win_ready    (win_ready),
        .vrd_valid    (vrd_valid),
        .vrd          (vrd),
        .vrd_ready    (vrd_ready),
        .pword_valid  (pword_valid),
        .pword        (pword),
        .ptx_valid    (ptx_valid),
        .ptx_word     (ptx_word),
        .ptx_ready    (ptx_ready),
        .port_in_reset(port_in_reset),
        .locked       (locked),
        .lock_change  (lock_change),
        .error_event  (error_event),
        .busy_slot    (busy_slot)
    );

  end

endmodule
