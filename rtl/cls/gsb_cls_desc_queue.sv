// ============================================================================
// gsb_cls_desc_queue.sv : descriptor queue on a 1R1W RAM
// ============================================================================

module gsb_cls_desc_queue #(
    parameter  type         T     = logic             [7:0],
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned CW    = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic          push,
    input  T              wdata,
    output logic          full,
    input  logic          pop,
    output logic          valid,
    output T              rdata,
    output logic [CW-1:0] count
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  // The count covers the RAM, the read in flight and the output stage, so a
  // credit taken against it stays correct whatever the read latency.
  logic [    CW-1:0] count_q;
  logic [OUT_CW-1:0] out_count_q;
  logic              pop_accept;

  assign valid      = (out_count_q != '0);
  assign pop_accept = pop && valid;
  assign full       = (count_q == CW'(DEPTH));
  assign count      = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CW'(push) - CW'(pop_accept);
    end
  end

  // --------------------------------------------------------------------------
  // RAM pointers
  // --------------------------------------------------------------------------
  logic [   AW-1:0] wr_addr_q;
  logic [   AW-1:0] rd_addr_q;
  logic [   CW-1:0] stored_q;
  logic             read_pending_q;
  logic             bypass;
  logic             ram_write;
  logic             read_issue;
  logic [WIDTH-1:0] ram_rdata;

  // A push skips the RAM while nothing older is stored or being read, so an
  // idle queue adds no latency. A read is issued only when the output stage
  // has room for its word even without a pop, so no input reaches the RAM.
  assign bypass     = push && (stored_q == '0) && !read_pending_q && (out_count_q != OUT_CW'(OUT_DEPTH));
  assign ram_write = push && !bypass;
  assign read_issue = (stored_q != '0) && (32'(out_count_q) + 32'(read_pending_q) < OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q      <= '0;
      rd_addr_q      <= '0;
      stored_q       <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_addr_q <= (wr_addr_q == AW'(DEPTH - 1)) ? '0 : wr_addr_q + 1'b1;
      end
      if (read_issue) begin
        rd_addr_q <= (rd_addr_q == AW'(DEPTH - 1)) ? '0 : rd_addr_q + 1'b1;
      end
      stored_q       <= stored_q + CW'(ram_write) - CW'(read_issue);
      read_pending_q <= read_issue;
    end
  end

  gsb_sram_1r1w #(
      .WORDS(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ren  (read_issue),
      .raddr(rd_addr_q),
      .rdata(ram_rdata),
      .wen  (ram_write),
      .waddr(wr_addr_q),
      .wdata(wdata)
  );

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  logic [ WIDTH-1:0] out_q     [OUT_DEPTH];
  logic              load;
  logic [ WIDTH-1:0] load_data;
  logic [OUT_CW-1:0] fill;

  assign load      = read_pending_q || bypass;
  assign load_data = read_pending_q ? ram_rdata : wdata;
  assign fill      = out_count_q - OUT_CW'(pop_accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= fill + OUT_CW'(load);
    end
  end

  // Head at out_q[0]
  always_ff @(posedge clk) begin
    for (int i = 0; i < OUT_DEPTH; i++) begin
      if (pop_accept && i < OUT_DEPTH - 1) begin
        out_q[i] <= out_q[i+1];
      end
      if (load && fill == OUT_CW'(i)) begin
        out_q[i] <= load_data;
      end
    end
  end

  assign rdata = T'(out_q[0]);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count_q) == 32'(stored_q) + 32'(read_pending_q) + 32'(out_count_q));

  a_output_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(out_count_q) + 32'(read_pending_q) <= OUT_DEPTH);

  a_load_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_pending_q && bypass));

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !pop |=> valid && $stable(rdata));
`endif

endmodule
