// ============================================================================
// gsb_async_fifo.sv : dual-clock FIFO with gray-code pointers
// ============================================================================

module gsb_async_fifo #(
    parameter  type T           = logic             [7:0],
    parameter  int  DEPTH       = 16,
    parameter  int  SYNC_STAGES = 2,
    localparam int  CW          = $clog2(DEPTH + 1)
) (
    // write side
    input  logic          wclk,
    input  logic          wrst_n,
    input  logic          push,
    input  T              wdata,
    output logic          full,
    output logic [CW-1:0] wr_free,

    // read side
    input  logic          rclk,
    input  logic          rrst_n,
    input  logic          pop,
    output logic          valid,
    output T              rdata,
    output logic [CW-1:0] rd_count
);

  localparam int AW = $clog2(DEPTH);
  localparam int PW = AW + 1;

  typedef logic [PW-1:0] pointer_t;

  function automatic pointer_t to_gray(pointer_t binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic pointer_t to_binary(pointer_t gray);
    pointer_t binary;
    binary[PW-1] = gray[PW-1];
    for (int i = PW - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  // --------------------------------------------------------------------------
  // Reset merge and peer handshake
  // --------------------------------------------------------------------------
  // Either reset clears both sides. If one side reset alone, its pointer would
  // restart at zero while the other kept its own, so entries written before the
  // reset would be replayed (or counted as free) after it. Each side therefore
  // takes the AND of both resets through its own reset synchronizer, and it
  // accepts nothing until it has seen the other side released as well.
  logic both_rst_n;
  logic wside_rst_n;
  logic rside_rst_n;
  logic wside_alive_q;
  logic rside_alive_q;
  logic w_ready;
  logic r_ready;

  assign both_rst_n = wrst_n & rrst_n;

  gsb_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_wside_reset (
      .clk       (wclk),
      .rst_n     (both_rst_n),
      .rst_sync_n(wside_rst_n)
  );

  gsb_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_rside_reset (
      .clk       (rclk),
      .rst_n     (both_rst_n),
      .rst_sync_n(rside_rst_n)
  );

  always_ff @(posedge wclk or negedge wside_rst_n) begin
    if (!wside_rst_n) begin
      wside_alive_q <= 1'b0;
    end else begin
      wside_alive_q <= 1'b1;
    end
  end

  always_ff @(posedge rclk or negedge rside_rst_n) begin
    if (!rside_rst_n) begin
      rside_alive_q <= 1'b0;
    end else begin
      rside_alive_q <= 1'b1;
    end
  end

  gsb_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_rside_alive_sync (
      .clk  (wclk),
      .rst_n(wside_rst_n),
      .d    (rside_alive_q),
      .q    (w_ready)
  );

  gsb_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_wside_alive_sync (
      .clk  (rclk),
      .rst_n(rside_rst_n),
      .d    (wside_alive_q),
      .q    (r_ready)
  );

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  T         storage_q   [DEPTH];
  pointer_t wbin_q;
  pointer_t wgray_q;
  pointer_t rbin_q;
  pointer_t rgray_q;
  logic     push_accept;
  logic     pop_accept;

  always_ff @(posedge wclk) begin
    if (push_accept) begin
      storage_q[wbin_q[AW-1:0]] <= wdata;
    end
  end

  assign rdata = storage_q[rbin_q[AW-1:0]];

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------
  pointer_t wbin_next;
  pointer_t rgray_wclk;
  pointer_t rbin_wclk;
  pointer_t used_wclk;

  assign push_accept = push && !full;
  assign wbin_next   = wbin_q + pointer_t'(push_accept);

  always_ff @(posedge wclk or negedge wside_rst_n) begin
    if (!wside_rst_n) begin
      wbin_q  <= '0;
      wgray_q <= '0;
    end else begin
      wbin_q  <= wbin_next;
      wgray_q <= to_gray(wbin_next);
    end
  end

  gsb_sync #(
      .WIDTH      (PW),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_rgray_sync (
      .clk  (wclk),
      .rst_n(wside_rst_n),
      .d    (rgray_q),
      .q    (rgray_wclk)
  );

  assign rbin_wclk = to_binary(rgray_wclk);
  assign used_wclk = wbin_q - rbin_wclk;
  assign full      = !w_ready || used_wclk[AW];
  assign wr_free   = w_ready ? CW'(DEPTH) - CW'(used_wclk) : '0;

  // --------------------------------------------------------------------------
  // Read side
  // --------------------------------------------------------------------------
  pointer_t rbin_next;
  pointer_t wgray_rclk;
  pointer_t wbin_rclk;
  pointer_t avail_rclk;

  assign valid      = r_ready && (avail_rclk != '0);
  assign rd_count   = r_ready ? CW'(avail_rclk) : '0;
  assign pop_accept = pop && valid;
  assign rbin_next  = rbin_q + pointer_t'(pop_accept);

  always_ff @(posedge rclk or negedge rside_rst_n) begin
    if (!rside_rst_n) begin
      rbin_q  <= '0;
      rgray_q <= '0;
    end else begin
      rbin_q  <= rbin_next;
      rgray_q <= to_gray(rbin_next);
    end
  end

  gsb_sync #(
      .WIDTH      (PW),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_wgray_sync (
      .clk  (rclk),
      .rst_n(rside_rst_n),
      .d    (wgray_q),
      .q    (wgray_rclk)
  );

  assign wbin_rclk  = to_binary(wgray_rclk);
  assign avail_rclk = wbin_rclk - rbin_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "gsb_async_fifo: DEPTH must be a power of two");
  end

  // Each check is disabled by the raw reset that clears its side as well as
  // by that side's synchronized reset. The synchronizer flops start from
  // random values, so the synchronized reset alone can read high in the first
  // cycles before the raw reset has reached them.
  a_wgray_one_bit :
  assert property (@(posedge wclk) disable iff (!both_rst_n || !wside_rst_n) $countones(
      wgray_q ^ $past(wgray_q)
  ) <= 1);

  a_rgray_one_bit :
  assert property (@(posedge rclk) disable iff (!both_rst_n || !rside_rst_n) $countones(
      rgray_q ^ $past(rgray_q)
  ) <= 1);

  a_no_overflow :
  assert property (@(posedge wclk) disable iff (!both_rst_n || !wside_rst_n)
      used_wclk <= pointer_t'(DEPTH));

  a_no_underflow :
  assert property (@(posedge rclk) disable iff (!both_rst_n || !rside_rst_n)
      avail_rclk <= pointer_t'(DEPTH));

  a_full_holds_pointer :
  assert property (@(posedge wclk) disable iff (!both_rst_n || !wside_rst_n)
      full |=> wbin_q == $past(
      wbin_q
  ));

  a_empty_holds_pointer :
  assert property (@(posedge rclk) disable iff (!both_rst_n || !rside_rst_n)
      !valid |=> rbin_q == $past(
      rbin_q
  ));

  a_write_closed_in_reset :
  assert property (@(posedge wclk) !w_ready |-> full && wr_free == '0);

  a_read_closed_in_reset :
  assert property (@(posedge rclk) !r_ready |-> !valid && rd_count == '0);
`endif

endmodule
