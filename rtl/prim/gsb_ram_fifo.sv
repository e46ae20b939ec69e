// ============================================================================
// gsb_ram_fifo.sv : single-clock FIFO on a 1R1W RAM
// ============================================================================

module gsb_ram_fifo #(
    parameter  int WIDTH = 64,
    parameter  int DEPTH = 128,
    localparam int CW    = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Synchronous flush, drops every entry
    input logic clear,

    // Write side
    input  logic             push,
    input  logic [WIDTH-1:0] wdata,
    output logic [   CW-1:0] free,

    // Read side, first word falls through
    input  logic             pop,
    output logic             valid,
    output logic [WIDTH-1:0] rdata,

    // Entries held, RAM and output stage together
    output logic [CW+1-1:0] level
);

  localparam int AW = $clog2(DEPTH);
  localparam int OUT_DEPTH = 3;
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);

  // --------------------------------------------------------------------------
  // RAM pointers
  // --------------------------------------------------------------------------
  logic [    AW-1:0] wr_addr_q;
  logic [    AW-1:0] rd_addr_q;
  logic [    CW-1:0] stored_q;
  logic              read_issue;
  logic              read_pending_q;
  logic [OUT_CW-1:0] out_count;
  logic [ WIDTH-1:0] ram_rdata;

  // A read is issued only when the output stage can take its word even if
  // nothing is popped, so the read path never depends on pop.
  assign read_issue = (stored_q != '0) && (32'(out_count) + 32'(read_pending_q) < OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q      <= '0;
      rd_addr_q      <= '0;
      stored_q       <= '0;
      read_pending_q <= 1'b0;
    end else if (clear) begin
      wr_addr_q      <= '0;
      rd_addr_q      <= '0;
      stored_q       <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push) begin
        wr_addr_q <= (wr_addr_q == AW'(DEPTH - 1)) ? '0 : wr_addr_q + 1'b1;
      end
      if (read_issue) begin
        rd_addr_q <= (rd_addr_q == AW'(DEPTH - 1)) ? '0 : rd_addr_q + 1'b1;
      end
      stored_q       <= stored_q + CW'(push) - CW'(read_issue);
      read_pending_q <= read_issue;
    end
  end

  assign free = CW'(DEPTH) - stored_q;

  gsb_sram_1r1w #(
      .WORDS(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ren  (read_issue),
      .raddr(rd_addr_q),
      .rdata(ram_rdata),
      .wen  (push),
      .waddr(wr_addr_q),
      .wdata(wdata)
  );

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  logic [ WIDTH-1:0] out_q       [OUT_DEPTH];
  logic [OUT_CW-1:0] out_count_q;
  logic              out_pop;

  assign out_count = out_count_q;
  assign valid     = out_count_q != '0;
  assign rdata     = out_q[0];
  assign out_pop   = pop && valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else if (clear) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + OUT_CW'(read_pending_q) - OUT_CW'(out_pop);
    end
  end

  // Shift register: the head is always out_q[0]
  always_ff @(posedge clk) begin
    for (int i = 0; i < OUT_DEPTH; i++) begin
      logic [OUT_CW-1:0] fill;
      fill = out_pop ? out_count_q - 1'b1 : out_count_q;
      if (out_pop && i < OUT_DEPTH - 1) begin
        out_q[i] <= out_q[i+1];
      end
      if (read_pending_q && OUT_CW'(i) == fill) begin
        out_q[i] <= ram_rdata;
      end
    end
  end

  assign level = (CW + 1)'(stored_q) + (CW + 1)'(read_pending_q) + (CW + 1)'(out_count_q);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push && !clear |-> stored_q != CW'(DEPTH));

  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);

  a_output_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(out_count_q) + 32'(read_pending_q) <= OUT_DEPTH);
`endif

endmodule
