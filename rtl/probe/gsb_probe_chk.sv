// ============================================================================
// gsb_probe_chk.sv : probe checker, sequence part and PRBS lanes
// ============================================================================

module gsb_probe_chk
  import gsb_pkg::*;
  import gsb_probe_chk_pkg::*;
#(
    parameter  gsb_cfg_t    CFG       = GSB_CFG_FULL,
    parameter  type         reg_req_t = gsb_reg_req_t,
    parameter  type         reg_rsp_t = gsb_reg_rsp_t,
    localparam int unsigned NP        = CFG.num_ports,
    localparam int unsigned NS        = CFG.probe_streams
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    input gsb_commit_t             commit,
    input logic        [GEN_W-1:0] generation,
    input logic        [   NP-1:0] port_in_reset,

    input  logic         pdesc_valid,
    input  gsb_desc_t    pdesc,
    output logic         pdesc_ready,
    input  logic         pvrd_valid,
    input  gsb_verdict_t pvrd,
    output logic         pvrd_ready,

    input logic            pword_valid[NP],
    input gsb_probe_word_t pword      [NP],

    output logic        psmp_valid,
    output gsb_sample_t psmp,
    input  logic        psmp_ready,

    output logic         [NUM_SLOTS-1:0] busy_slot,
    output gsb_irq_src_t                 irq_src
);

  gsb_pchk_stream_cfg_t                     stream_cfg     [  NUM_SLOTS] [NS];
  logic                 [        RUN_W-1:0] lock_run;
  logic                 [LOCK_WINDOW_W-1:0] lock_window;
  logic                 [  THRESHOLD_W-1:0] lock_threshold;
  logic                 [           NS-1:0] restart;
  gsb_pchk_seq_event_t                      seq_event;
  gsb_pchk_lane_event_t                     lane_event     [         NP];
  logic                 [           NP-1:0] locked;
  logic                 [           NS-1:0] started;
  logic                 [        SEQ_W-1:0] expected       [NS];
  logic                 [    NUM_SLOTS-1:0] seq_busy;
  logic                 [    NUM_SLOTS-1:0] lane_busy      [         NP];

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  gsb_probe_chk_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_req       (reg_req),
      .reg_rsp       (reg_rsp),
      .commit_valid  (commit.valid),
      .commit_gen    (commit.gen),
      .stream_cfg    (stream_cfg),
      .lock_run      (lock_run),
      .lock_window   (lock_window),
      .lock_threshold(lock_threshold),
      .restart       (restart),
      .seq_event     (seq_event),
      .lane_event    (lane_event),
      .locked        (locked),
      .started       (started),
      .expected      (expected)
  );

  // --------------------------------------------------------------------------
  // Sequence part
  // --------------------------------------------------------------------------
  gsb_probe_chk_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .pdesc_valid(pdesc_valid),
      .pdesc      (pdesc),
      .pdesc_ready(pdesc_ready),
      .pvrd_valid (pvrd_valid),
      .pvrd       (pvrd),
      .pvrd_ready (pvrd_ready),
      .psmp_valid (psmp_valid),
      .psmp       (psmp),
      .psmp_ready (psmp_ready),
      .stream_cfg (stream_cfg),
      .restart    (restart),
      .seq_event  (seq_event),
      .started    (started),
      .expected   (expected),
      .busy_slot  (seq_busy)
  );

  // --------------------------------------------------------------------------
  // PRBS lanes
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_lane
    gsb_probe_chk_lane #(
        .CFG       (CFG),
        .PORT_INDEX(p)
    ) u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .port_in_reset (port_in_reset[p]),
        .word_valid    (pword_valid[p]),
        .word          (pword[p]),
        .stream_cfg    (stream_cfg),
        .lock_run      (lock_run),
        .lock_window   (lock_window),
        .lock_threshold(lock_threshold),
        .lane_event    (lane_event[p]),
        .locked        (locked[p]),
        .busy_slot     (lane_busy[p])
    );
  end

  // --------------------------------------------------------------------------
  // Slots in use and interrupt source
  // --------------------------------------------------------------------------
  always_comb begin
    busy_slot = seq_busy;
    for (int p = 0; p < NP; p++) begin
      busy_slot = busy_slot | lane_busy[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_src <= '0;
    end else begin
      irq_src <= '0;
      for (int p = 0; p < NP; p++) begin
        if (lane_event[p].lock_gain || lane_event[p].lock_loss) begin
          irq_src.probe_event <= 1'b1;
        end
      end
    end
  end

  // Every item carries its own generation, and bank swaps are not a concern here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{generation, commit.map_swap};
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NS >= 2 && NS <= (1 << STREAM_W) && (NS & (NS - 1)) == 0)
    else $fatal(1, "gsb_probe_chk: probe_streams must be 2, 4 or 8");
    assert (CFG.probe_pend_depth >= 1 && CFG.probe_sample_depth >= 1)
    else $fatal(1, "gsb_probe_chk: probe queue depths must be at least 1");
  end

  localparam gsb_irq_src_t PROBE_ONLY = '{probe_event: 1'b1, default: 1'b0};

  a_sample_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      psmp_valid |-> psmp.source >= SOURCE_W'(PROBE_SOURCE0));

  a_irq_only_probe :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_src & ~PROBE_ONLY) == '0);
`endif

endmodule
