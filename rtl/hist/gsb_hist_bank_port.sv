// ============================================================================
// gsb_hist_bank_port.sv : histogram bank RAM with registered, shared pins
// ============================================================================

module gsb_hist_bank_port #(
    parameter int unsigned WORDS  = 512,
    parameter int unsigned WIDTH  = 64,
    parameter type         word_t = logic [WIDTH-1:0],
    localparam int unsigned AW    = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Pipeline side, chosen a cycle ahead of the pins
    input logic          own_read,
    input logic [AW-1:0] own_raddr,
    input logic          own_write,
    input logic [AW-1:0] own_waddr,
    input word_t         own_wdata,

    // Scanner and host side, used when the pipeline does not own the port
    input logic          ext_ren,
    input logic [AW-1:0] ext_raddr,
    input logic          ext_wen,
    input logic [AW-1:0] ext_waddr,
    input word_t         ext_wdata,

    output word_t rdata
);

  logic          ren_q;
  logic [AW-1:0] raddr_q;
  logic          wen_q;
  logic [AW-1:0] waddr_q;
  word_t         wdata_q;

  // --------------------------------------------------------------------------
  // Pin registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ren_q <= 1'b0;
      wen_q <= 1'b0;
    end else begin
      ren_q <= own_read || ext_ren;
      wen_q <= own_write || ext_wen;
    end
  end

  always_ff @(posedge clk) begin
    raddr_q <= own_read ? own_raddr : ext_raddr;
    waddr_q <= own_write ? own_waddr : ext_waddr;
    wdata_q <= own_write ? own_wdata : ext_wdata;
  end

  gsb_sram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ren  (ren_q),
      .raddr(raddr_q),
      .rdata(rdata),
      .wen  (wen_q),
      .waddr(waddr_q),
      .wdata(wdata_q)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_read_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(own_read && ext_ren));

  a_write_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(own_write && ext_wen));

  a_own_write_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
    own_write |=> wen_q && (waddr_q == $past(own_waddr)) && (wdata_q == $past(own_wdata)));
`endif

endmodule
