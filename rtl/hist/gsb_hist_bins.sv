// ============================================================================
// gsb_hist_bins.sv : bin banks and read-modify-write pipeline
// ============================================================================

module gsb_hist_bins #(
    parameter  int unsigned WORDS       = 16384,
    parameter  int unsigned COUNT_WIDTH = 48,
    parameter  int unsigned EPOCH_WIDTH = 16,
    localparam int unsigned AW          = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned WORD_W      = COUNT_WIDTH + EPOCH_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Increment requests, one cycle ahead of the bank read
    input logic                   in_valid,
    input logic                   in_bank,
    input logic [         AW-1:0] in_addr,
    input logic [EPOCH_WIDTH-1:0] in_interval,

    // Scanner, host and clear access to a bank the pipeline does not use.
    // Read data returns two cycles after ext_ren.
    input  logic              ext_ren  [2],
    input  logic [    AW-1:0] ext_raddr[2],
    output logic [WORD_W-1:0] ext_rdata[2],
    input  logic              ext_wen  [2],
    input  logic [    AW-1:0] ext_waddr[2],
    input  logic [WORD_W-1:0] ext_wdata[2],

    output logic busy
);

  typedef struct packed {
    logic [EPOCH_WIDTH-1:0] epoch;
    logic [COUNT_WIDTH-1:0] count;
  } word_t;

  typedef struct packed {
    logic          bank;
    logic [AW-1:0] addr;
  } key_t;

  typedef enum logic [1:0] {
    SOURCE_BANK,
    SOURCE_WRITE,
    SOURCE_HOLD1,
    SOURCE_HOLD2
  } source_e;

  localparam int unsigned AHEAD = 3;

  // --------------------------------------------------------------------------
  // Pipeline registers
  // --------------------------------------------------------------------------

  // Stage EN drives the bank read, RD registers the read data, UP adds one,
  // WR writes the bank. The holds H1 and H2 keep the words written one and
  // two cycles ago, because a read issued in those cycles returned the older
  // data.
  logic                      en_valid_q;
  key_t                      en_key_q;
  logic    [EPOCH_WIDTH-1:0] en_interval_q;
  logic                      rd_valid_q;
  key_t                      rd_key_q;
  logic    [EPOCH_WIDTH-1:0] rd_interval_q;
  logic    [      AHEAD-1:0] rd_match_q;
  logic    [      AHEAD-1:0] rd_same_q;
  logic                      up_valid_q;
  key_t                      up_key_q;
  logic    [EPOCH_WIDTH-1:0] up_interval_q;
  source_e                   up_source_q;
  logic                      up_fresh_q;
  logic    [COUNT_WIDTH-1:0] up_bank_count_q;
  logic                      wr_valid_q;
  key_t                      wr_key_q;
  word_t                     wr_word_q;
  logic                      h1_valid_q;
  key_t                      h1_key_q;
  logic    [COUNT_WIDTH-1:0] h1_count_q;
  logic                      h2_valid_q;
  key_t                      h2_key_q;
  logic    [COUNT_WIDTH-1:0] h2_count_q;

  key_t                      in_key;
  word_t                     bank_rdata      [2];
  word_t                     up_new_word;

  assign in_key = '{bank: in_bank, addr: in_addr};

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------

  // Every bank pin comes straight from a register, because each one fans out
  // to all tiles of the bank. The owner is chosen a cycle ahead: the request
  // stage for reads, UP for writes, so the pipeline reads in EN and writes in
  // WR. External accesses reach the pins one cycle after they are presented.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    gsb_hist_bank_port #(
        .WORDS (WORDS),
        .WIDTH (WORD_W),
        .word_t(logic [WORD_W-1:0])
    ) u_port (
        .clk      (clk),
        .rst_n    (rst_n),
        .own_read (in_valid && (in_bank == 1'(b))),
        .own_raddr(in_addr),
        .own_write(up_valid_q && (up_key_q.bank == 1'(b))),
        .own_waddr(up_key_q.addr),
        .own_wdata(up_new_word),
        .ext_ren  (ext_ren[b]),
        .ext_raddr(ext_raddr[b]),
        .ext_wen  (ext_wen[b]),
        .ext_waddr(ext_waddr[b]),
        .ext_wdata(ext_wdata[b]),
        .rdata    (bank_rdata[b])
    );

    assign ext_rdata[b] = bank_rdata[b];
  end

  // --------------------------------------------------------------------------
  // Read-modify-write pipeline
  // --------------------------------------------------------------------------

  // Matches are taken in EN against the three requests ahead, which sit in
  // WR, H1 and H2 when this one reaches UP. The nearest one wins. The
  // source and the interval rule are settled in RD, so UP only selects and
  // adds.
  word_t   rd_bank_word;
  source_e rd_source;
  logic    rd_fresh;
  logic [COUNT_WIDTH-1:0] up_old_count;

  assign rd_bank_word = bank_rdata[rd_key_q.bank];

  always_comb begin
    rd_source = SOURCE_BANK;
    rd_fresh  = rd_bank_word.epoch != rd_interval_q;
    for (int k = AHEAD - 1; k >= 0; k--) begin
      if (rd_match_q[k]) begin
        rd_source = source_e'(k + 1);
        rd_fresh  = !rd_same_q[k];
      end
    end
  end

  always_comb begin
    unique case (up_source_q)
      SOURCE_WRITE: up_old_count = wr_word_q.count;
      SOURCE_HOLD1: up_old_count = h1_count_q;
      SOURCE_HOLD2: up_old_count = h2_count_q;
      default:      up_old_count = up_bank_count_q;
    endcase
    up_new_word.epoch = up_interval_q;
    up_new_word.count = (up_fresh_q ? '0 : up_old_count) + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_valid_q <= 1'b0;
      rd_valid_q <= 1'b0;
      up_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
      h1_valid_q <= 1'b0;
      h2_valid_q <= 1'b0;
    end else begin
      en_valid_q <= in_valid;
      rd_valid_q <= en_valid_q;
      up_valid_q <= rd_valid_q;
      wr_valid_q <= up_valid_q;
      h1_valid_q <= wr_valid_q;
      h2_valid_q <= h1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    en_key_q        <= in_key;
    en_interval_q   <= in_interval;

    rd_key_q        <= en_key_q;
    rd_interval_q   <= en_interval_q;
    rd_match_q[0]   <= rd_valid_q && (rd_key_q == en_key_q);
    rd_match_q[1]   <= up_valid_q && (up_key_q == en_key_q);
    rd_match_q[2]   <= wr_valid_q && (wr_key_q == en_key_q);
    rd_same_q[0]    <= rd_interval_q == en_interval_q;
    rd_same_q[1]    <= up_interval_q == en_interval_q;
    rd_same_q[2]    <= wr_word_q.epoch == en_interval_q;

    up_key_q        <= rd_key_q;
    up_interval_q   <= rd_interval_q;
    up_source_q     <= rd_source;
    up_fresh_q      <= rd_fresh;
    up_bank_count_q <= rd_bank_word.count;

    wr_key_q        <= up_key_q;
    wr_word_q       <= up_new_word;
    h1_key_q        <= wr_key_q;
    h1_count_q      <= wr_word_q.count;
    h2_key_q        <= h1_key_q;
    h2_count_q      <= h1_count_q;
  end

  // An external read presented now reaches the pins next cycle and misses
  // the writes of EN, RD and UP.
  assign busy = en_valid_q || rd_valid_q || up_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A forwarded word is the newest one of its key still missing in the bank.
  a_forward_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid_q && (up_source_q == SOURCE_WRITE) |-> wr_valid_q && (wr_key_q == up_key_q));

  a_forward_hold1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid_q && (up_source_q == SOURCE_HOLD1)
    |-> h1_valid_q && (h1_key_q == up_key_q) && !(wr_valid_q && (wr_key_q == up_key_q)));

  a_forward_hold2 :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid_q && (up_source_q == SOURCE_HOLD2)
    |-> h2_valid_q && (h2_key_q == up_key_q) && !(h1_valid_q && (h1_key_q == up_key_q))
        && !(wr_valid_q && (wr_key_q == up_key_q)));

  a_bank_word_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid_q && (up_source_q == SOURCE_BANK)
    |-> !(wr_valid_q && (wr_key_q == up_key_q)) && !(h1_valid_q && (h1_key_q == up_key_q))
        && !(h2_valid_q && (h2_key_q == up_key_q)));
`endif

endmodule
