// ============================================================================
// gsb_axil_slave.sv : AXI4-Lite slave to one register transaction
// ============================================================================

module gsb_axil_slave
  import gsb_pkg::*;
#(
    parameter int AGE_W = 16
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [ REG_DATA_W-1:0] s_axil_wdata,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [ REG_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Register transaction, held until bus_done
    input  logic                  hold_shadow,
    output logic                  bus_valid,
    output logic                  bus_write,
    output logic [REG_ADDR_W-1:0] bus_addr,
    output logic [REG_DATA_W-1:0] bus_wdata,
    output logic [     AGE_W-1:0] bus_age,
    input  logic                  bus_done,
    input  logic [           1:0] bus_resp,
    input  logic [REG_DATA_W-1:0] bus_rdata
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                   aw_full_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic                   w_full_q;
  logic [ REG_DATA_W-1:0] w_data_q;
  logic                   ar_full_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic [      AGE_W-1:0] write_age_q;

  logic                   active_q;
  logic                   busy_q;
  logic                   write_q;
  logic [ REG_ADDR_W-1:0] addr_q;
  logic [ REG_DATA_W-1:0] wdata_q;
  logic [      AGE_W-1:0] age_q;
  logic                   last_write_q;

  logic                   misaligned;
  logic                   request_done;
  logic [            1:0] request_resp;

  logic                   bvalid_q;
  logic [            1:0] bresp_q;
  logic                   rvalid_q;
  logic [            1:0] rresp_q;
  logic [ REG_DATA_W-1:0] rdata_q;

  logic                   write_ready;
  logic                   read_ready;
  logic                   issue_write;
  logic                   issue_read;

  // --------------------------------------------------------------------------
  // Address and data capture
  // --------------------------------------------------------------------------

  // No handshake is taken while in reset or in the cycle it is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign s_axil_awready = active_q && !aw_full_q;
  assign s_axil_wready  = active_q && !w_full_q;
  assign s_axil_arready = active_q && !ar_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q   <= 1'b0;
      w_full_q    <= 1'b0;
      ar_full_q   <= 1'b0;
      write_age_q <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_q <= 1'b1;
      end else if (issue_write) begin
        aw_full_q <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_full_q <= 1'b1;
      end else if (issue_write) begin
        w_full_q <= 1'b0;
      end

      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_q <= 1'b1;
      end else if (issue_read) begin
        ar_full_q <= 1'b0;
      end

      // Cycles since both write handshakes completed, for the commit latency
      if (!(aw_full_q && w_full_q)) begin
        write_age_q <= AGE_W'(1);
      end else if (write_age_q != '1) begin
        write_age_q <= write_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // --------------------------------------------------------------------------
  // Issue, alternating between reads and writes
  // --------------------------------------------------------------------------

  assign write_ready = aw_full_q && w_full_q && !bvalid_q && !(hold_shadow && aw_addr_q[SHADOW_BIT]);
  assign read_ready = ar_full_q && !rvalid_q;
  assign issue_write = !busy_q && write_ready && !(read_ready && last_write_q);
  assign issue_read = !busy_q && read_ready && !issue_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      write_q      <= 1'b0;
      last_write_q <= 1'b0;
    end else begin
      if (issue_write || issue_read) begin
        busy_q       <= 1'b1;
        write_q      <= issue_write;
        last_write_q <= issue_write;
      end else if (request_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_write) begin
      addr_q  <= REG_ADDR_W'(aw_addr_q);
      wdata_q <= w_data_q;
      age_q   <= (write_age_q == '1) ? write_age_q : write_age_q + 1'b1;
    end else if (issue_read) begin
      addr_q  <= REG_ADDR_W'(ar_addr_q);
      wdata_q <= '0;
      age_q   <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Unaligned accesses
  // --------------------------------------------------------------------------

  // Answered here with SLVERR and never put on the register bus, so no block
  // decodes address bits 1:0
  assign misaligned = addr_q[1:0] != 2'b00;
  assign request_done = busy_q && (misaligned || bus_done);
  assign request_resp = misaligned ? RESP_SLVERR : bus_resp;

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------

  assign bus_valid = busy_q && !misaligned;
  assign bus_write = write_q;
  assign bus_addr = addr_q;
  assign bus_wdata = wdata_q;
  assign bus_age = age_q;

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= '0;
      rvalid_q <= 1'b0;
      rresp_q  <= '0;
    end else begin
      if (request_done && write_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= request_resp;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end

      if (request_done && !write_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= request_resp;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    // Every error read returns zero
    if (request_done && !write_q) begin
      rdata_q <= (request_resp == RESP_OKAY) ? bus_rdata : '0;
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp  = rresp_q;
  assign s_axil_rdata  = rdata_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_done_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bus_done |-> bus_valid);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && !request_done |=> busy_q && $stable(
      addr_q
  ) && $stable(
      write_q
  ) && $stable(
      wdata_q
  ));

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_no_held_shadow_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_write |-> !(hold_shadow && aw_addr_q[SHADOW_BIT]));

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && (s_axil_rresp != RESP_OKAY) |-> s_axil_rdata == '0);

  a_misaligned_write_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && misaligned && write_q |=> s_axil_bvalid && (s_axil_bresp == RESP_SLVERR));

  a_misaligned_read_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && misaligned && !write_q |=> s_axil_rvalid && (s_axil_rresp == RESP_SLVERR));

  // No register strobe or read side effect from an unaligned access
  a_bus_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) bus_valid |-> bus_addr[1:0] == 2'b00);
`endif

`ifdef FORMAL
  a_bus_aligned_formal :
  assert property (@(posedge clk) !rst_n || !bus_valid || (bus_addr[1:0] == 2'b00));
`endif

endmodule
