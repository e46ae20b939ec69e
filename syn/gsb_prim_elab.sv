// ============================================================================
// gsb_prim_elab.sv : primitives at design sizes, for elaboration checks
// ============================================================================

module gsb_prim_elab (
    input  logic         clk_core,
    input  logic         clk_port,
    input  logic         rst_core_n,
    input  logic         rst_port_n,
    input  logic [127:0] data_in,
    input  logic [  7:0] control_in,
    output logic [127:0] data_out,
    output logic [ 31:0] status_out
);

  typedef logic [71:0] record_t;

  // --------------------------------------------------------------------------
  // Reset and synchronizers
  // --------------------------------------------------------------------------
  logic rst_sync_n;
  logic flag_sync;

  gsb_reset_sync #(
      .STAGES(2)
  ) u_reset_sync (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .rst_sync_n(rst_sync_n)
  );

  gsb_sync #(
      .WIDTH (1),
      .STAGES(3)
  ) u_sync (
      .clk  (clk_core),
      .rst_n(rst_sync_n),
      .d    (control_in[7]),
      .q    (flag_sync)
  );

  // --------------------------------------------------------------------------
  // FIFOs
  // --------------------------------------------------------------------------
  logic    async_full;
  logic [5:0] async_free;
  logic    async_valid;
  record_t async_rdata;
  logic [5:0] async_count;
  logic    fifo_full;
  logic    fifo_empty;
  record_t fifo_rdata;
  logic [2:0] fifo_count;

  gsb_async_fifo #(
      .T    (record_t),
      .DEPTH(32)
  ) u_async_fifo (
      .wclk    (clk_port),
      .wrst_n  (rst_port_n),
      .push    (control_in[0]),
      .wdata   (data_in[71:0]),
      .full    (async_full),
      .wr_free (async_free),
      .rclk    (clk_core),
      .rrst_n  (rst_sync_n),
      .pop     (control_in[1]),
      .valid   (async_valid),
      .rdata   (async_rdata),
      .rd_count(async_count)
  );

  gsb_fifo #(
      .T    (record_t),
      .DEPTH(5)
  ) u_fifo (
      .clk  (clk_core),
      .rst_n(rst_sync_n),
      .push (async_valid),
      .wdata(async_rdata),
      .full (fifo_full),
      .pop  (control_in[2]),
      .rdata(fifo_rdata),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  // --------------------------------------------------------------------------
  // Arbiter
  // --------------------------------------------------------------------------
  logic [7:0] grant;
  logic [2:0] grant_index;
  logic       grant_valid;

  gsb_rr_arbiter #(
      .N(8)
  ) u_arbiter (
      .clk        (clk_core),
      .rst_n      (rst_sync_n),
      .req        (data_in[127:120]),
      .accept     (control_in[3]),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // --------------------------------------------------------------------------
  // RAMs
  // --------------------------------------------------------------------------
  logic [511:0] table_rdata;
  logic [511:0] short_table_rdata;
  logic [ 63:0] bank_rdata;
  logic [191:0] ring_rdata;

  gsb_sram_1rw #(
      .WORDS(256),
      .WIDTH(512)
  ) u_table (
      .clk  (clk_core),
      .en   (control_in[4]),
      .we   (control_in[5]),
      .addr (data_in[7:0]),
      .wdata({4{data_in}}),
      .rdata(table_rdata)
  );

  gsb_sram_1rw #(
      .WORDS(64),
      .WIDTH(512)
  ) u_short_table (
      .clk  (clk_core),
      .en   (control_in[4]),
      .we   (control_in[5]),
      .addr (data_in[13:8]),
      .wdata({4{data_in}}),
      .rdata(short_table_rdata)
  );

  gsb_sram_1r1w #(
      .WORDS(16384),
      .WIDTH(64)
  ) u_bank (
      .clk  (clk_core),
      .ren  (control_in[4]),
      .raddr(data_in[13:0]),
      .rdata(bank_rdata),
      .wen  (control_in[5]),
      .waddr(data_in[29:16]),
      .wdata(data_in[127:64])
  );

  gsb_sram_1r1w #(
      .WORDS(128),
      .WIDTH(192)
  ) u_ring (
      .clk  (clk_core),
      .ren  (control_in[6]),
      .raddr(data_in[6:0]),
      .rdata(ring_rdata),
      .wen  (control_in[5]),
      .waddr(data_in[14:8]),
      .wdata({data_in[63:0], data_in})
  );

  // --------------------------------------------------------------------------
  // CRC and PRBS
  // --------------------------------------------------------------------------
  logic        crc_valid;
  logic [31:0] crc;
  logic        crc_ok;
  logic [63:0] prbs_data;
  logic [30:0] prbs_state;
  logic [63:0] prbs_error;
  logic [30:0] prbs_seed;

  gsb_crc32 u_crc32 (
      .clk           (clk_port),
      .rst_n         (rst_port_n),
      .in_valid      (control_in[0]),
      .in_sof        (control_in[1]),
      .in_data       (data_in[63:0]),
      .in_bytes      (data_in[67:64]),
      .out_valid     (crc_valid),
      .out_crc       (crc),
      .out_residue_ok(crc_ok)
  );

  gsb_prbs u_prbs (
      .mode     (control_in[1:0]),
      .state    (data_in[94:64]),
      .rx_data  (data_in[63:0]),
      .gen_data (prbs_data),
      .gen_state(prbs_state),
      .rx_error (prbs_error),
      .rx_state (prbs_seed)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign data_out = {
    table_rdata[511:384] ^ table_rdata[383:256] ^ table_rdata[255:128] ^ table_rdata[127:0] ^
    short_table_rdata[511:384] ^ short_table_rdata[383:256] ^ short_table_rdata[255:128] ^
    short_table_rdata[127:0]
  } ^ {bank_rdata, prbs_data} ^ {ring_rdata[191:128], ring_rdata[127:64] ^ prbs_error}
    ^ {fifo_rdata[71:0], async_rdata[55:0]} ^ {64'd0, ring_rdata[63:0]};
  assign status_out = crc ^ {prbs_state ^ prbs_seed, crc_ok}
                    ^ {async_full, async_free, async_count, fifo_full, fifo_empty, fifo_count,
                       grant, grant_index, grant_valid, crc_valid, flag_sync};

endmodule
