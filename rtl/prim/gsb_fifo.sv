// ============================================================================
// gsb_fifo.sv : synchronous FIFO, flop storage, push/full pop/empty
// ============================================================================

module gsb_fifo #(
    parameter  type T     = logic             [7:0],
    parameter  int  DEPTH = 4,
    localparam int  CW    = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          push,
    input  T              wdata,
    output logic          full,
    input  logic          pop,
    output T              rdata,
    output logic          empty,
    output logic [CW-1:0] count
);

  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [AW-1:0] index_t;

  function automatic index_t next_index(index_t index);
    return (index == index_t'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  T                storage_q   [DEPTH];
  index_t          wr_index_q;
  index_t          rd_index_q;
  logic   [CW-1:0] count_q;
  logic            push_accept;
  logic            pop_accept;

  // --------------------------------------------------------------------------
  // Handshake
  // --------------------------------------------------------------------------
  assign full        = (count_q == CW'(DEPTH));
  assign empty       = (count_q == '0);
  assign count       = count_q;
  assign push_accept = push && !full;
  assign pop_accept  = pop && !empty;

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_index_q <= '0;
      rd_index_q <= '0;
      count_q    <= '0;
    end else begin
      if (push_accept) begin
        wr_index_q <= next_index(wr_index_q);
      end
      if (pop_accept) begin
        rd_index_q <= next_index(rd_index_q);
      end
      if (push_accept != pop_accept) begin
        count_q <= push_accept ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (push_accept) begin
      storage_q[wr_index_q] <= wdata;
    end
  end

  assign rdata = storage_q[rd_index_q];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1)
    else $fatal(1, "gsb_fifo: DEPTH must be at least 1");
  end

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) full && !pop_accept |=> full);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) empty && !push_accept |=> empty);

  a_pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_index_q == rd_index_q) == (empty || full));
`endif

endmodule
