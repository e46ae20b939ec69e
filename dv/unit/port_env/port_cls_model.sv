// ============================================================================
// port_cls_model.sv : classifier side of one port's window and verdict lanes
// ============================================================================

module port_cls_model
  import gsb_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,
    input logic rst_port_n,
    input logic port_in_reset,

    input  logic         win_valid,
    input  gsb_window_t  win,
    output logic         win_ready,
    input  logic         vrd_valid,
    input  gsb_verdict_t vrd,
    output logic         vrd_ready,

    input int win_ready_pct,
    input int vrd_ready_pct
);

  timeunit 1ns; timeprecision 1ps;

  // --------------------------------------------------------------------------
  // Items
  // --------------------------------------------------------------------------
  // The cycle item has no constraint block on purpose. Verilator hands every
  // constrained randomize() to a solver process, about 50 calls a second,
  // which a call per core cycle cannot afford.
  class ready_item;
    int window_pct = 100;
    int verdict_pct = 100;
    rand bit [31:0] window_roll;
    rand bit [31:0] verdict_roll;
    bit window_ready;
    bit verdict_ready;

    function void post_randomize();
      window_ready  = (window_roll % 100) < window_pct;
      verdict_ready = (verdict_roll % 100) < verdict_pct;
    endfunction
  endclass

  // Cycles between the port's flush handshake and its acceptance by the
  // second consumer, drawn once per flush token
  class flush_item;
    rand int unsigned lag;

    constraint c_lag {
      lag dist {
        0        := 2,
        [1 :  8] := 2,
        [9 : 40] := 1
      };
    }
  endclass

  ready_item cycle_item = new();
  flush_item token_item = new();

  function automatic void seed_items(int unsigned seed);
    cycle_item.srandom(seed);
    token_item.srandom(seed + 1);
  endfunction

  // --------------------------------------------------------------------------
  // Ready rolls
  // --------------------------------------------------------------------------
  logic window_roll_q;
  logic verdict_roll_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      window_roll_q  <= 1'b0;
      verdict_roll_q <= 1'b0;
    end else begin
      cycle_item.window_pct  = win_ready_pct;
      cycle_item.verdict_pct = vrd_ready_pct;
      if (cycle_item.randomize() == 0) $error("ready item did not randomize");
      window_roll_q  <= cycle_item.window_ready;
      verdict_roll_q <= cycle_item.verdict_ready;
    end
  end

  // --------------------------------------------------------------------------
  // Window rule
  // --------------------------------------------------------------------------
  // No window is taken while the port is in reset, nor from the rise of
  // port_in_reset until the flush token has been accepted. A window is taken
  // at the earliest in the cycle after its first offer, because the arbiter
  // works on registered requests.
  logic              flush_taken;
  logic              in_reset_seen_q;
  logic              flush_hold_q;
  logic        [5:0] lag_left_q;
  logic              offered_q;
  int unsigned       lag;

  assign flush_taken = vrd_valid && vrd_ready && vrd.kind == VERDICT_FLUSH;

  // The hold ends with the core reset, which no flush token follows
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      in_reset_seen_q <= 1'b1;
      flush_hold_q    <= 1'b0;
      lag_left_q      <= '0;
    end else begin
      in_reset_seen_q <= port_in_reset;
      if (port_in_reset && !in_reset_seen_q) begin
        flush_hold_q <= 1'b1;
        lag_left_q   <= '0;
      end else if (flush_hold_q && lag_left_q != 0) begin
        lag_left_q <= lag_left_q - 1'b1;
        if (lag_left_q == 1) flush_hold_q <= 1'b0;
      end else if (flush_hold_q && flush_taken) begin
        if (token_item.randomize() == 0) $error("flush item did not randomize");
        lag = token_item.lag;
        lag_left_q <= 6'(lag);
        if (lag == 0) flush_hold_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) offered_q <= 1'b0;
    else offered_q <= win_valid && !win_ready;
  end

  assign win_ready = rst_core_n && window_roll_q && offered_q && !port_in_reset && !flush_hold_q;
  assign vrd_ready = rst_core_n && verdict_roll_q;

  // --------------------------------------------------------------------------
  // Delivery record
  // --------------------------------------------------------------------------
  // Windows taken whose verdict has not come, up to the next flush token
  logic window_taken;
  logic verdict_taken;
  int   open_windows;
  int   holds = 0;
  int   refused_cycles = 0;

  assign window_taken  = win_valid && win_ready && !win.marker;
  assign verdict_taken = vrd_valid && vrd_ready && vrd.kind == VERDICT_END;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      open_windows <= 0;
    end else if (flush_taken) begin
      open_windows <= 0;
    end else begin
      open_windows <= open_windows + int'(window_taken) - int'(verdict_taken);
    end
  end

  always @(posedge clk_core) begin
    if (rst_core_n && port_in_reset && !in_reset_seen_q) holds++;
    if (rst_core_n && win_valid && (port_in_reset || flush_hold_q)) refused_cycles++;
  end

  final begin
    $display("classifier model: %0d reset holds, %0d cycles with a window refused by a hold",
             holds, refused_cycles);
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // An offer that is refused stays offered, unchanged, until it is taken.
  // Only the start of a reset may drop it.
  gsb_window_t win_q;

  always @(posedge clk_core) win_q <= win;

  a_offer_held :
  assert property (@(posedge clk_core) disable iff (!rst_core_n || !rst_port_n || port_in_reset)
    win_valid && !win_ready |=> win_valid && win == win_q);

  // A verdict follows the window of its frame, so a refused window has none
  a_verdict_after_window :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    verdict_taken |-> open_windows + int'(window_taken) > 0);

endmodule
