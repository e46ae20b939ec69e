// ============================================================================
// gsb_hist_ghost.sv : ghost counter around the bin pipeline
// ============================================================================

module gsb_hist_ghost #(
    parameter  int unsigned WORDS       = 4,
    parameter  int unsigned COUNT_WIDTH = 4,
    parameter  int unsigned EPOCH_WIDTH = 2,
    localparam int unsigned AW          = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned WORD_W      = COUNT_WIDTH + EPOCH_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Free request stream
    input logic                   in_valid,
    input logic                   in_bank,
    input logic [         AW-1:0] in_addr,
    input logic [EPOCH_WIDTH-1:0] in_interval,

    // Watched word, taken during the clear
    input logic          watch_bank,
    input logic [AW-1:0] watch_addr,

    output logic clearing,
    output logic check_valid,
    output logic check_ok
);

  typedef struct packed {
    logic [EPOCH_WIDTH-1:0] epoch;
    logic [COUNT_WIDTH-1:0] count;
  } word_t;

  // --------------------------------------------------------------------------
  // Clear after reset, as the engine does
  // --------------------------------------------------------------------------

  logic [AW-1:0] clear_addr_q;
  logic          request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing     <= 1'b1;
      clear_addr_q <= '0;
    end else if (clearing) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == AW'(WORDS - 1)) clearing <= 1'b0;
    end
  end

  // Requests wait for the clear, like the commit interlock of the engine
  assign request = in_valid && !clearing;

  // --------------------------------------------------------------------------
  // Pipeline under check
  // --------------------------------------------------------------------------

  logic              ext_ren  [2];
  logic [    AW-1:0] ext_raddr[2];
  logic [WORD_W-1:0] ext_rdata[2];
  logic              ext_wen  [2];
  logic [    AW-1:0] ext_waddr[2];
  logic [WORD_W-1:0] ext_wdata[2];
  logic              busy;
  logic              probe;

  gsb_hist_bins #(
      .WORDS      (WORDS),
      .COUNT_WIDTH(COUNT_WIDTH),
      .EPOCH_WIDTH(EPOCH_WIDTH)
  ) u_bins (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (request),
      .in_bank    (in_bank),
      .in_addr    (in_addr),
      .in_interval(in_interval),
      .ext_ren    (ext_ren),
      .ext_raddr  (ext_raddr),
      .ext_rdata  (ext_rdata),
      .ext_wen    (ext_wen),
      .ext_waddr  (ext_waddr),
      .ext_wdata  (ext_wdata),
      .busy       (busy)
  );

  // The watched word is read whenever no write is pending for it and no
  // request holds the read port of its bank. The read reaches the bank pins
  // one cycle later and returns its data one cycle after that.
  logic          watch_bank_q;
  logic [AW-1:0] watch_addr_q;

  assign probe = !clearing && !busy && !(request && (in_bank == watch_bank_q));

  for (genvar b = 0; b < 2; b++) begin : g_port
    assign ext_ren[b]   = probe && (watch_bank_q == 1'(b));
    assign ext_raddr[b] = watch_addr_q;
    assign ext_wen[b]   = clearing;
    assign ext_waddr[b] = clear_addr_q;
    assign ext_wdata[b] = '0;
  end

  // --------------------------------------------------------------------------
  // Ghost counter
  // --------------------------------------------------------------------------

  logic                    probe_q;
  logic                    ghost_valid_q;
  logic  [COUNT_WIDTH-1:0] ghost_count_q;
  logic  [EPOCH_WIDTH-1:0] ghost_epoch_q;
  logic                    hit;
  word_t                   word;

  assign hit = request && (in_bank == watch_bank_q) && (in_addr == watch_addr_q);

  // The watched word is taken while the clear runs and held afterwards
  always_ff @(posedge clk) begin
    if (clearing) begin
      watch_bank_q <= watch_bank;
      watch_addr_q <= watch_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_valid_q <= 1'b0;
      ghost_count_q <= '0;
      ghost_epoch_q <= '0;
      probe_q       <= 1'b0;
      check_valid   <= 1'b0;
    end else begin
      probe_q     <= probe;
      check_valid <= probe_q;
      if (hit) begin
        ghost_valid_q <= 1'b1;
        ghost_epoch_q <= in_interval;
        if (ghost_valid_q && (in_interval == ghost_epoch_q)) begin
          ghost_count_q <= ghost_count_q + 1'b1;
        end else begin
          ghost_count_q <= COUNT_WIDTH'(1);
        end
      end
    end
  end

  // Data read against the ghost as it was in the probe cycle: a hit in the
  // probe cycle itself has not reached the bank yet.
  logic                   ghost_valid_p_q;
  logic [COUNT_WIDTH-1:0] ghost_count_p_q;
  logic [EPOCH_WIDTH-1:0] ghost_epoch_p_q;
  logic                   ghost_valid_d_q;
  logic [COUNT_WIDTH-1:0] ghost_count_d_q;
  logic [EPOCH_WIDTH-1:0] ghost_epoch_d_q;

  always_ff @(posedge clk) begin
    ghost_valid_p_q <= ghost_valid_q;
    ghost_count_p_q <= ghost_count_q;
    ghost_epoch_p_q <= ghost_epoch_q;
    ghost_valid_d_q <= ghost_valid_p_q;
    ghost_count_d_q <= ghost_count_p_q;
    ghost_epoch_d_q <= ghost_epoch_p_q;
  end

  assign word = ext_rdata[watch_bank_q];
  assign check_ok = ghost_valid_d_q ? ((word.count == ghost_count_d_q) && (word.epoch == ghost_epoch_d_q))
                                    : (word.count == '0);

  // --------------------------------------------------------------------------
  // No lost increment
  // --------------------------------------------------------------------------

`ifdef FORMAL
  a_no_lost_increment :
  assert property (@(posedge clk) !rst_n || !check_valid || check_ok);

  c_count_checked :
  cover property (@(posedge clk) rst_n && check_valid && ghost_valid_d_q
                  && (ghost_count_d_q == COUNT_WIDTH'(3)));

  c_forward_oldest :
  cover property (@(posedge clk) rst_n && u_bins.up_valid_q && (u_bins.up_source_q == 2'd3));
`elsif VERILATOR
  a_no_lost_increment :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> check_ok);
`endif

endmodule
