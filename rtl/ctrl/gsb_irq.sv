// ============================================================================
// gsb_irq.sv : interrupt status, enable mask and level output
// ============================================================================

module gsb_irq
  import gsb_pkg::*;
#(
    localparam int IRQ_W = $bits(gsb_irq_src_t)
) (
    input logic clk,
    input logic rst_n,

    input gsb_irq_src_t events,

    input logic             status_clear,
    input logic [IRQ_W-1:0] status_clear_mask,
    input logic             enable_write,
    input logic [IRQ_W-1:0] enable_wdata,

    output logic [IRQ_W-1:0] status,
    output logic [IRQ_W-1:0] enable,
    output logic             irq
);

  logic [IRQ_W-1:0] status_q;
  logic [IRQ_W-1:0] enable_q;
  logic             irq_q;
  logic [IRQ_W-1:0] status_next;

  // An event in the cycle of a clear wins, so no event is lost
  always_comb begin
    status_next = status_q;
    if (status_clear) begin
      status_next = status_next & ~status_clear_mask;
    end
    status_next = status_next | events;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_next;
      if (enable_write) begin
        enable_q <= enable_wdata;
      end
      irq_q <= |(status_next & (enable_write ? enable_wdata : enable_q));
    end
  end

  assign status = status_q;
  assign enable = enable_q;
  assign irq    = irq_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq_q == |(status_q & enable_q));

  a_event_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) events != '0 |=> (status_q & $past(
      events
  )) == $past(
      events
  ));
`endif

endmodule
