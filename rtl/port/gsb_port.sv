// ============================================================================
// gsb_port.sv : port front end, receive, transmit and assembler
// ============================================================================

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

  localparam int unsigned CDC_DEPTH = CFG.rec_cdc_depth;
  localparam int unsigned LEVEL_W = $clog2(CFG.rec_fifo_depth + 1);
  localparam int unsigned TC_DEPTH = CFG.tc_fifo_depth;
  localparam int unsigned PTX_DEPTH = CFG.ptx_fifo_depth;
  localparam int unsigned REC_CW = $clog2(CDC_DEPTH + 1);
  localparam int unsigned PTX_CW = $clog2(PTX_DEPTH + 1);
  localparam int unsigned CFG_W = 2 + LEN_W + 16;

  // The replica sets its time from a TC_SYNC 17 port cycles after the pop
  // (intake, error pipeline, jump and counter resolve). Timestamps are taken
  // as valid only after this many cycles, which leaves a margin of four.
  localparam int unsigned SYNC_SETTLE = 20;
  localparam int unsigned SETTLE_W = $clog2(SYNC_SETTLE + 1);

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  // A core reset also clears the port-side generation, epoch and frame
  // state, so the port domain runs from the AND of both resets.
  logic both_rst_n;
  logic port_rst_n;
  logic port_rst_core_n;
  logic port_up;

  assign both_rst_n = rst_port_n & rst_core_n;

  gsb_reset_sync u_port_reset (
      .clk       (clk_port),
      .rst_n     (both_rst_n),
      .rst_sync_n(port_rst_n)
  );

  gsb_reset_sync u_port_reset_core (
      .clk       (clk_core),
      .rst_n     (rst_port_n),
      .rst_sync_n(port_rst_core_n)
  );

  gsb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_port_up_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (port_rst_core_n),
      .q    (port_up)
  );

  // --------------------------------------------------------------------------
  // Clock-crossing FIFOs
  // --------------------------------------------------------------------------
  /* verilator lint_off PINCONNECTEMPTY */  // unused fill levels stay open
  logic                   rec_push;
  gsb_frec_t              rec_wdata;
  logic                   rec_full;
  logic      [REC_CW-1:0] rec_free;
  logic                   cdc_pop;
  logic                   cdc_valid;
  gsb_frec_t              cdc_rdata;

  gsb_async_fifo #(
      .T    (gsb_frec_t),
      .DEPTH(CDC_DEPTH)
  ) u_rec_fifo (
      .wclk    (clk_port),
      .wrst_n  (rst_port_n),
      .push    (rec_push),
      .wdata   (rec_wdata),
      .full    (rec_full),
      .wr_free (rec_free),
      .rclk    (clk_core),
      .rrst_n  (rst_core_n),
      .pop     (cdc_pop),
      .valid   (cdc_valid),
      .rdata   (cdc_rdata),
      .rd_count()
  );

  logic        tc_full;
  logic        tc_head_valid;
  gsb_tc_msg_t tc_head;
  logic        tc_pop;

  assign tc_ready = !tc_full;

  gsb_async_fifo #(
      .T    (gsb_tc_msg_t),
      .DEPTH(TC_DEPTH)
  ) u_tc_fifo (
      .wclk    (clk_core),
      .wrst_n  (rst_core_n),
      .push    (tc_valid),
      .wdata   (tc_msg),
      .full    (tc_full),
      .wr_free (),
      .rclk    (clk_port),
      .rrst_n  (rst_port_n),
      .pop     (tc_pop),
      .valid   (tc_head_valid),
      .rdata   (tc_head),
      .rd_count()
  );

  logic                       ptx_full;
  logic                       ptx_head_valid;
  gsb_ptx_word_t              ptx_head;
  logic          [PTX_CW-1:0] ptx_count;
  logic                       ptx_pop;

  assign ptx_ready = !ptx_full;

  gsb_async_fifo #(
      .T    (gsb_ptx_word_t),
      .DEPTH(PTX_DEPTH)
  ) u_ptx_fifo (
      .wclk    (clk_core),
      .wrst_n  (rst_core_n),
      .push    (ptx_valid),
      .wdata   (ptx_word),
      .full    (ptx_full),
      .wr_free (),
      .rclk    (clk_port),
      .rrst_n  (rst_port_n),
      .pop     (ptx_pop),
      .valid   (ptx_head_valid),
      .rdata   (ptx_head),
      .rd_count(ptx_count)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Static settings into the port domain
  // --------------------------------------------------------------------------
  logic             rx_enable_core;
  logic             tx_enable_core;
  logic [LEN_W-1:0] max_length_core;
  logic [     15:0] probe_type_core;
  logic             rx_enable;
  logic             tx_enable;
  logic [LEN_W-1:0] max_length;
  logic [     15:0] probe_type;

  // Quasi-static. The receiver holds MAX_LENGTH and PROBE_ETHERTYPE from an
  // accepted start to the frame end, so they may change once RX_ENABLE is
  // clear.
  gsb_sync #(
      .WIDTH      (CFG_W),
      .RESET_VALUE({1'b0, 1'b0, LEN_W'(1518), ETH_PROBE_DFLT})
  ) u_settings_sync (
      .clk  (clk_port),
      .rst_n(port_rst_n),
      .d    ({rx_enable_core, tx_enable_core, max_length_core, probe_type_core}),
      .q    ({rx_enable, tx_enable, max_length, probe_type})
  );

  // --------------------------------------------------------------------------
  // Time replica and time/control split
  // --------------------------------------------------------------------------
  gsb_ts_t                now;
  /* verilator lint_off UNUSEDSIGNAL */  // the receiver tracks SYNC itself, lock error has no register yet
  logic                   synced_replica;
  logic    [        15:0] lock_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   replica_ready;
  logic                   commit_ready;
  logic                   rx_synced;
  logic                   sync_pop;
  logic    [SETTLE_W-1:0] settle_q;
  logic                   now_valid_q;

  assign tc_pop   = tc_head_valid && (tc_head.kind != TC_COMMIT || commit_ready);
  assign sync_pop = tc_pop && tc_head.kind == TC_SYNC;

  // Replica time valid: from SYNC_SETTLE cycles after the last TC_SYNC
  always_ff @(posedge clk_port or negedge port_rst_n) begin
    if (!port_rst_n) begin
      settle_q    <= '0;
      now_valid_q <= 1'b0;
    end else if (sync_pop) begin
      settle_q    <= SETTLE_W'(SYNC_SETTLE);
      now_valid_q <= 1'b0;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
      if (settle_q == SETTLE_W'(1)) begin
        now_valid_q <= 1'b1;
      end
    end
  end

  gsb_time_replica #(
      .CFG(CFG)
  ) u_replica (
      .clk       (clk_port),
      .rst_n     (port_rst_n),
      .tc_valid  (tc_pop),
      .tc_msg    (tc_head),
      .tc_ready  (replica_ready),
      .now       (now),
      .synced    (synced_replica),
      .lock_error(lock_error)
  );

  // --------------------------------------------------------------------------
  // Receive and transmit
  // --------------------------------------------------------------------------
  gsb_port_rx #(
      .CFG   (CFG),
      .REC_CW(REC_CW)
  ) u_rx (
      .clk         (clk_port),
      .rst_n       (port_rst_n),
      .xgmii_rxd   (xgmii_rxd),
      .xgmii_rxc   (xgmii_rxc),
      .now         (now),
      .now_valid   (now_valid_q),
      .rx_enable   (rx_enable),
      .max_length  (max_length),
      .probe_type  (probe_type),
      .commit_valid(tc_pop && tc_head.kind == TC_COMMIT),
      .commit_gen  (tc_head.gen),
      .commit_time (tc_head.u),
      .commit_ready(commit_ready),
      .sync_valid  (sync_pop),
      .sync_gen    (tc_head.gen),
      .synced      (rx_synced),
      .rec_push    (rec_push),
      .rec_data    (rec_wdata),
      .rec_full    (rec_full),
      .rec_free    (rec_free)
  );

  gsb_port_tx #(
      .CFG   (CFG),
      .PTX_CW(PTX_CW)
  ) u_tx (
      .clk      (clk_port),
      .rst_n    (port_rst_n),
      .now      (now),
      .tx_enable(tx_enable),
      .ptx_valid(ptx_head_valid),
      .ptx_word (ptx_head),
      .ptx_count(ptx_count),
      .ptx_pop  (ptx_pop),
      .xgmii_txd(xgmii_txd),
      .xgmii_txc(xgmii_txc)
  );

  // --------------------------------------------------------------------------
  // Core side
  // --------------------------------------------------------------------------
  logic                       in_reset_q;
  logic                       port_was_up_q;
  logic                       event_valid;
  gsb_frame_end_t             event_end;
  logic                       event_dropped;
  logic           [      7:0] event_overruns;
  logic                       event_truncated;
  logic           [LEVEL_W:0] record_level;
  logic                       rec_valid;
  gsb_frec_t                  rec_rdata;
  logic                       rec_pop;
  logic                       rec_near_full;
  logic                       rec_drop;
  logic                       rec_keep_start;
  logic                       locked_q;
  logic                       synced_core;

  // In reset until the port is released and both core-side FIFO halves
  // accept again
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      in_reset_q <= 1'b1;
    end else if (!port_up) begin
      in_reset_q <= 1'b1;
    end else if (!tc_full && !ptx_full) begin
      in_reset_q <= 1'b0;
    end
  end

  assign port_in_reset = in_reset_q;

  // A port reset after the port was up needs a flush token; the first
  // release after a core reset does not, because the core restarts empty.
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      port_was_up_q <= 1'b0;
    end else if (port_up) begin
      port_was_up_q <= 1'b1;
    end
  end

  // The record FIFO is emptied while the port is down, so nothing written
  // before a port reset is delivered after it
  gsb_port_rx_admit #(
      .CFG(CFG)
  ) u_admit (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .clear          (!port_up),
      .cdc_valid      (cdc_valid),
      .cdc_data       (cdc_rdata),
      .cdc_pop        (cdc_pop),
      .rec_valid      (rec_valid),
      .rec_data       (rec_rdata),
      .rec_pop        (rec_pop),
      .rec_drop       (rec_drop),
      .rec_near_full  (rec_near_full),
      .rec_keep_start (rec_keep_start),
      .event_overruns (event_overruns),
      .event_truncated(event_truncated),
      .level          (record_level)
  );

  gsb_port_asm #(
      .PORT_INDEX(PORT_INDEX)
  ) u_asm (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .port_reset    (port_was_up_q && !port_up),
      .rec_valid     (rec_valid),
      .rec_data      (rec_rdata),
      .rec_near_full (rec_near_full),
      .rec_keep_start(rec_keep_start),
      .rec_pop       (rec_pop),
      .rec_drop      (rec_drop),
      .win_valid     (win_valid),
      .win           (win),
      .win_ready     (win_ready),
      .vrd_valid     (vrd_valid),
      .vrd           (vrd),
      .vrd_ready     (vrd_ready),
      .pword_valid   (pword_valid),
      .pword         (pword),
      .event_valid   (event_valid),
      .event_end     (event_end),
      .event_dropped (event_dropped),
      .busy_slot     (busy_slot)
  );

  gsb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_locked_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (now.locked),
      .q    (locked)
  );

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      locked_q <= 1'b0;
    end else begin
      locked_q <= locked;
    end
  end

  assign lock_change = locked != locked_q;

  gsb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_synced_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (rx_synced),
      .q    (synced_core)
  );

  gsb_port_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .LEVEL_W  (LEVEL_W)
  ) u_regs (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .locked         (locked),
      .in_reset       (in_reset_q),
      .synced         (synced_core),
      .event_valid    (event_valid),
      .event_end      (event_end),
      .event_dropped  (event_dropped),
      .event_overruns (event_overruns),
      .event_truncated(event_truncated),
      .record_level   (record_level),
      .error_event    (error_event),
      .rx_enable      (rx_enable_core),
      .tx_enable      (tx_enable_core),
      .max_length     (max_length_core),
      .probe_type     (probe_type_core)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The time base drops its waiting messages once the port is in reset
  a_tc_stable :
  assert property (@(posedge clk_core) disable iff (!rst_core_n || port_in_reset)
      tc_valid && !tc_ready |=> tc_valid && $stable(
      tc_msg
  ));

  a_ptx_stable :
  assert property (@(posedge clk_core) disable iff (!rst_core_n || port_in_reset)
      ptx_valid && !ptx_ready |=> ptx_valid && $stable(
      ptx_word
  ));

  a_valid_time_synced :
  assert property (@(posedge clk_port) disable iff (!port_rst_n) now_valid_q |-> rx_synced);

  a_replica_always_ready :
  assert property (@(posedge clk_port) disable iff (!port_rst_n) replica_ready);

  // The settings bits may resolve a port cycle apart. RX_ENABLE and the
  // settings it guards must change at least three core cycles apart, so a
  // start accepted next to a write sees every bit settled.
  logic              rx_enable_seen_q;
  logic [LEN_W+15:0] guarded_seen_q;
  logic              enable_change;
  logic              guarded_change;
  logic [       1:0] enable_recent_q;
  logic [       1:0] guarded_recent_q;

  assign enable_change  = rx_enable_core != rx_enable_seen_q;
  assign guarded_change = {max_length_core, probe_type_core} != guarded_seen_q;

  always_ff @(posedge clk_core) begin
    rx_enable_seen_q <= rx_enable_core;
    guarded_seen_q   <= {max_length_core, probe_type_core};
    enable_recent_q  <= {enable_recent_q[0], enable_change};
    guarded_recent_q <= {guarded_recent_q[0], guarded_change};
  end

  a_settings_apart_from_enable :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      guarded_change |-> !enable_change && enable_recent_q == '0);

  a_enable_apart_from_settings :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      enable_change |-> guarded_recent_q == '0);

  a_no_transfer_in_reset :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      !port_up |-> !tc_ready && !ptx_ready && !cdc_valid);
`endif

endmodule
