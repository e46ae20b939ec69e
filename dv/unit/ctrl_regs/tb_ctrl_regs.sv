// ============================================================================
// tb_ctrl_regs.sv : control register access, decode errors and interrupts
// ============================================================================

module tb_ctrl_regs;

  timeunit 1ns; timeprecision 1ps;

  import gsb_pkg::*;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int IRQ_W = $bits(gsb_irq_src_t);

  localparam int NO_ANSWER = -1;

  `include "ctrl_alone.svh"

  task automatic expect_read(logic [19:0] address, logic [31:0] expected,
                             logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(address, data, resp);
    check(resp == expected_resp, $sformatf(
          "read %05h resp %0d, expected %0d", address, resp, expected_resp));
    // Every error read returns zero
    if (expected_resp != OKAY) expected = '0;
    check(data == expected, $sformatf("read %05h data %08h, expected %08h", address, data, expected
          ));
  endtask

  function automatic int stub_total();
    int total = 0;
    foreach (stub_count[p]) total += stub_count[p];
    return total;
  endfunction

  task automatic expect_write(logic [19:0] address, logic [31:0] data, logic [1:0] expected_resp);
    logic [1:0] resp;
    axi_write(address, data, resp);
    check(resp == expected_resp, $sformatf(
          "write %05h resp %0d, expected %0d", address, resp, expected_resp));
  endtask

  // Expected unit port for a block address, -1 for DECERR
  function automatic int expected_port(logic [19:0] address);
    case (address[19:16])
      4'h1:             return REGP_TIME;
      4'h2:             return REGP_PORT0 + int'(address[12:10]);
      4'h3:             return REGP_CLASSIFY;
      4'h4:             return REGP_CORR;
      4'h5:             return REGP_ROUTER;
      4'h6, 4'h8, 4'h9: return REGP_HIST;
      4'h7:             return REGP_PROBE_GEN;
      4'hA:             return REGP_PROBE_CHK;
      4'hB:             return REGP_DMA;
      default:          return -1;
    endcase
  endfunction

  // Address and data together from a falling edge, until both are taken
  task automatic send_write(logic [19:0] address, logic [31:0] data);
    awvalid = 1'b1;
    awaddr  = address;
    wvalid  = 1'b1;
    wdata   = data;
    while (awvalid || wvalid) begin
      bit aw_fire;
      bit w_fire;
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      @(negedge clk);
      if (aw_fire) awvalid = 1'b0;
      if (w_fire) wvalid = 1'b0;
    end
  endtask

  // Handshakes of the write in flight. No unit may see a write before both.
  bit aw_taken = 0;
  bit w_taken = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_taken <= 0;
      w_taken  <= 0;
    end else begin
      if (awvalid && awready) aw_taken <= 1;
      if (wvalid && wready) w_taken <= 1;
      if (bvalid && bready) begin
        aw_taken <= 0;
        w_taken  <= 0;
      end
      for (int p = 0; p < REGP_COUNT; p++) begin
        if (reg_req[p].valid && reg_req[p].write && !(aw_taken && w_taken)) begin
          check(0, $sformatf("port %0d saw a write before both handshakes", p));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] scratch;
    logic [31:0] status;
    int start;
    logic [19:0] read_only[9] = '{
        20'h00000,
        20'h00004,
        20'h00008,
        20'h0000C,
        20'h00014,
        20'h00018,
        20'h0001C,
        20'h00020,
        20'h00028
    };
    logic [3:0] absent[4] = '{4'hC, 4'hD, 4'hE, 4'hF};
    int data_leads[4] = '{3, -3, 1, -1};
    logic [19:0] held_writes[2] = '{REG_SCRATCH, 20'h00000};

    axi_idle_after = 0;
    release_reset();

    // Identification and configuration
    expect_read(20'h00000, 32'h4753_4258, OKAY);
    expect_read(20'h00004, 32'h0001_0000, OKAY);
    expect_read(20'h00008, {
                8'(CFG.table_banks), 8'(CFG.num_hists), 8'(CFG.num_groups), 8'(CFG.num_ports)},
                OKAY);
    expect_read(20'h0000C, {16'(CFG.buckets_per_half), 16'(CFG.num_rules)}, OKAY);
    expect_read(20'h00010, 32'h0, OKAY);
    expect_read(20'h00014, 32'h0, OKAY);
    expect_read(20'h00018, 32'h0, OKAY);
    expect_read(20'h0001C, 32'h0, OKAY);
    expect_read(20'h00020, 32'h0, OKAY);
    expect_read(20'h00024, 32'h0, OKAY);
    expect_read(20'h00028, 32'h0, OKAY);
    expect_read(20'h0002C, 32'h0, OKAY);
    expect_read(20'h00030, 32'h0, OKAY);
    expect_read(20'h00034, 32'h0, OKAY);
    expect_read(20'h00038, 32'h0, OKAY);

    // Read-only registers refuse writes, unmapped offsets fail
    foreach (read_only[i]) begin
      expect_write(read_only[i], 32'hFFFF_FFFF, SLVERR);
    end
    expect_read(20'h00000, 32'h4753_4258, OKAY);
    expect_read(20'h00018, 32'h0, OKAY);
    expect_read(20'h0003C, 32'h0, SLVERR);
    expect_read(20'h00400, 32'h0, SLVERR);
    expect_read(20'h08000, 32'h0, SLVERR);
    expect_write(20'h08010, 32'h1, SLVERR);
    expect_write(20'h0003C, 32'h1, SLVERR);

    // The control block's own refusals flag nothing
    expect_read(REG_ERROR_STATUS, 32'h0, OKAY);
    expect_read(20'h0002C, 32'h0, OKAY);

    // Scratch
    repeat (8) begin
      scratch = $urandom;
      expect_write(20'h00038, scratch, OKAY);
      expect_read(20'h00038, scratch, OKAY);
    end

    // Forwarding to every unit port, reads then writes then reads back
    for (int block = 1; block < 16; block++) begin
      for (int k = 0; k < 10; k++) begin
        logic [19:0] address;
        int          port;
        int          count_before;
        address = {4'(block), 16'($urandom) & 16'hFFFC};
        if (address[11:0] == STUB_ERROR_OFFSET) address[11:0] = 12'h000;
        port = expected_port(address);
        if (port < 0) begin
          expect_read(address, 32'h0, DECERR);
          expect_write(address, $urandom, DECERR);
        end else begin
          count_before = stub_count[port];
          expect_read(address, stub_default(port, address), OKAY);
          check(stub_count[port] == count_before + 1, $sformatf(
                "read %05h not seen by port %0d", address, port));
          check(stub_addr[port] == address && !stub_write[port], "stub saw a different read");
          data = $urandom;
          expect_write(address, data, OKAY);
          check(stub_addr[port] == address && stub_write[port], "stub saw a different write");
          expect_read(address, data, OKAY);
        end
      end
    end

    // Decode errors are flagged, then cleared by W1C
    expect_read(20'h00034, 32'h1, OKAY);
    expect_write(20'h00034, 32'h1, OKAY);
    expect_read(20'h00034, 32'h0, OKAY);

    // Each absent unit block gives DECERR
    foreach (absent[i]) begin
      expect_read({absent[i], 16'h0000}, 32'h0, DECERR);
      expect_write({absent[i], 16'h8000}, 32'h0, DECERR);
    end

    // Unit error becomes SLVERR and UNIT_ERROR
    expect_write(20'h00034, 32'hF, OKAY);
    expect_read(20'h40FFC, 32'h0, SLVERR);
    expect_write(20'h5_8FFC, 32'h0, SLVERR);
    expect_read(20'h00034, 32'h2, OKAY);
    expect_write(20'h00034, 32'h2, OKAY);

    // Unaligned accesses in every block, mapped or not, reach no unit and
    // change nothing
    expect_write(20'h00038, 32'h1357_9BDF, OKAY);
    expect_write(20'h00030, 32'h0, OKAY);
    expect_write(20'h0002C, 32'hFFFF_FFFF, OKAY);
    axi_read(REG_COMMIT_STATUS, status, resp);
    for (int block = 0; block < 16; block++) begin
      for (int low = 1; low < 4; low++) begin
        logic [19:0] address;
        int          count_before;
        address = {4'(block), 16'($urandom) & 16'hFFFC} | 20'(low);
        count_before = stub_total();
        expect_read(address, 32'h0, SLVERR);
        expect_write(address, 32'hFFFF_FFFF, SLVERR);
        check(stub_total() == count_before, $sformatf("unaligned %05h reached a unit", address));
      end
    end
    foreach (read_only[i]) begin
      expect_write(read_only[i] | 20'h2, 32'hFFFF_FFFF, SLVERR);
    end
    expect_write(REG_COMMIT | 20'h1, 32'h1, SLVERR);
    expect_write(REG_CONTROL | 20'h3, 32'h1, SLVERR);
    expect_write(REG_SCRATCH | 20'h2, 32'h0, SLVERR);
    expect_write(20'h00030 | 20'h1, 32'hFFFF_FFFF, SLVERR);
    expect_read(REG_ERROR_STATUS | 20'h1, 32'h0, SLVERR);
    repeat (4) @(negedge clk);
    check(!commit.valid && !barrier_pending && !irq, "unaligned COMMIT write acted");
    expect_read(REG_COMMIT_STATUS, status, OKAY);
    expect_read(REG_GENERATION, 32'h0, OKAY);
    expect_read(REG_COMMIT_COUNT, 32'h0, OKAY);
    expect_read(REG_SCRATCH, 32'h1357_9BDF, OKAY);
    expect_read(REG_ERROR_STATUS, 32'h0, OKAY);
    expect_read(20'h0002C, 32'h0, OKAY);
    expect_read(20'h00030, 32'h0, OKAY);
    expect_write(REG_SCRATCH, scratch, OKAY);

    // Slow unit inside the limit, then a unit that never answers
    stub_delay[REGP_CLASSIFY] = 200;
    expect_read(20'h30100, stub_default(REGP_CLASSIFY, 20'h30100), OKAY);
    stub_delay[REGP_CLASSIFY] = 100000;
    start = cycle;
    expect_read(20'h30104, 32'h0, SLVERR);
    check(cycle - start >= REG_TIMEOUT && cycle - start <= REG_TIMEOUT + 8, $sformatf(
          "timeout after %0d cycles", cycle - start));
    expect_read(20'h00034, 32'h4, OKAY);
    // Let the stub see the dropped request count_before it answers again
    stub_delay[REGP_CLASSIFY] = 0;
    repeat (4) @(negedge clk);
    expect_read(20'h30100, stub_default(REGP_CLASSIFY, 20'h30100), OKAY);
    expect_write(20'h00034, 32'hF, OKAY);

    // Reads and a held write do not block each other: a read during a slow write
    stub_delay[REGP_CORR] = 50;
    fork
      begin
        logic [1:0] write_resp;
        axi_write(20'h40200, 32'h1234_5678, write_resp);
        check(write_resp == OKAY, "slow write failed");
      end
      begin
        repeat (3) @(negedge clk);
        expect_read(20'h00038, scratch, OKAY);
      end
    join
    stub_delay[REGP_CORR] = 0;

    // Write address and data in separate cycles, in either order
    foreach (data_leads[i]) begin
      int          count_before;
      logic [31:0] value;
      value         = $urandom;
      count_before  = stub_count[REGP_CORR];
      axi_data_lead = data_leads[i];
      expect_write(20'h40300, value, OKAY);
      axi_data_lead = 0;
      check(stub_count[REGP_CORR] == count_before + 1, $sformatf(
            "split write with data lead %0d seen %0d times",
            data_leads[i],
            stub_count[REGP_CORR] - count_before
            ));
      expect_read(20'h40300, value, OKAY);
      axi_data_lead = data_leads[i];
      expect_write(REG_SCRATCH, ~value, OKAY);
      axi_data_lead = 0;
      expect_read(REG_SCRATCH, ~value, OKAY);
    end

    // BREADY held low: the response keeps its code, and a read completes meanwhile
    foreach (held_writes[i]) begin
      logic [1:0] held_resp;
      held_resp = (held_writes[i] == REG_SCRATCH) ? OKAY : SLVERR;
      bready = 1'b0;
      @(negedge clk);
      send_write(held_writes[i], 32'h0BAD_CAFE);
      while (!bvalid) @(negedge clk);
      repeat (8) begin
        @(negedge clk);
        check(bvalid && bresp == held_resp, "write response changed while BREADY was low");
      end
      expect_read(20'h00000, 32'h4753_4258, OKAY);
      check(bvalid && bresp == held_resp, "write response lost during a read");
      bready = 1'b1;
      @(negedge clk);
      check(!bvalid, "write response not taken");
    end
    expect_read(REG_SCRATCH, 32'h0BAD_CAFE, OKAY);

    // RREADY held low: the data stays, and a second read waits behind it
    expect_write(REG_SCRATCH, 32'h1234_ABCD, OKAY);
    rready = 1'b0;
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = REG_SCRATCH;
    while (!arready) @(negedge clk);
    @(negedge clk);
    araddr = 20'h00004;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    repeat (8) begin
      check(rvalid && rdata == 32'h1234_ABCD && rresp == OKAY,
            "read data changed while RREADY was low");
      @(negedge clk);
    end
    rready = 1'b1;
    @(negedge clk);
    while (!rvalid) @(negedge clk);
    check(rdata == 32'h0001_0000 && rresp == OKAY, $sformatf("second read returned %08h", rdata));
    @(negedge clk);

    // An event in the cycle that writes 1 to its status bit leaves the bit set
    expect_write(20'h00030, 32'h1FF, OKAY);
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      @(negedge clk);
      irq_src = gsb_irq_src_t'(1 << bit_index);
      @(negedge clk);
      irq_src = '0;
      fork
        expect_write(20'h0002C, 32'(1 << bit_index), OKAY);
        begin
          while (!u_control.u_irq.status_clear) @(negedge clk);
          irq_src = gsb_irq_src_t'(1 << bit_index);
          @(negedge clk);
          irq_src = '0;
        end
      join
      repeat (2) @(negedge clk);
      check(irq, $sformatf("irq low after source %0d met its clear", bit_index));
      expect_read(20'h0002C, 32'(1 << bit_index), OKAY);
      expect_write(20'h0002C, 32'(1 << bit_index), OKAY);
      expect_read(20'h0002C, 32'h0, OKAY);
    end
    expect_write(20'h00030, 32'h0, OKAY);
    expect_write(20'h00034, 32'hF, OKAY);

    // Interrupts: every source bit, enable mask, level output and W1C
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      expect_write(20'h00030, 32'h0, OKAY);
      @(negedge clk);
      irq_src = gsb_irq_src_t'(1 << bit_index);
      @(negedge clk);
      irq_src = '0;
      repeat (2) @(negedge clk);
      check(!irq, "irq without enable");
      expect_read(20'h0002C, 32'(1 << bit_index), OKAY);
      expect_write(20'h00030, 32'(1 << bit_index), OKAY);
      repeat (2) @(negedge clk);
      check(irq, $sformatf("irq low with source %0d enabled", bit_index));
      expect_write(20'h0002C, 32'h0, OKAY);
      check(irq, "irq cleared by a write of zero");
      expect_write(20'h0002C, 32'(1 << bit_index), OKAY);
      repeat (2) @(negedge clk);
      check(!irq, "irq still high after W1C");
      expect_read(20'h0002C, 32'h0, OKAY);
    end
    expect_write(20'h00030, 32'h7F, OKAY);
    expect_read(20'h00030, 32'h7F, OKAY);

    // Control errors raise the ERROR interrupt bit
    expect_read(20'hC0000, 32'h0, DECERR);
    repeat (2) @(negedge clk);
    check(irq, "DECERR did not raise the error interrupt");
    expect_read(20'h0002C, 32'h1, OKAY);
    expect_write(20'h0002C, 32'h1, OKAY);
    expect_write(20'h00034, 32'hF, OKAY);
    expect_write(20'h00030, 32'h0, OKAY);

    // Commit barrier done raises COMMIT_DONE
    @(negedge clk);
    expect_write(20'h00010, 32'h1, OKAY);
    repeat (4) @(negedge clk);
    check(barrier_pending, "no barrier pending after commit");
    expect_read(20'h00018, 32'h0000_0001, OKAY);
    barrier_done = 1'b1;
    @(negedge clk);
    barrier_done = 1'b0;
    repeat (2) @(negedge clk);
    check(!barrier_pending, "barrier still pending");
    expect_read(20'h0002C, 32'h40, OKAY);

    // An unaligned shadow write is held like any shadow write, then refused
    begin
      int count_before;
      int answered_at;
      count_before = stub_total();
      answered_at  = 0;
      expect_write(REG_COMMIT, 32'h1, OKAY);
      repeat (4) @(negedge clk);
      check(barrier_pending, "no barrier pending after the second commit");
      fork
        begin
          logic [1:0] held_resp;
          axi_write(20'h5_8001, 32'hFFFF_FFFF, held_resp);
          answered_at = cycle;
          check(held_resp == SLVERR, "held unaligned shadow write not refused");
        end
        begin
          repeat (30) @(negedge clk);
          check(answered_at == 0, "unaligned shadow write answered while held");
          barrier_done = 1'b1;
          @(negedge clk);
          barrier_done = 1'b0;
        end
      join
      check(stub_total() == count_before, "held unaligned shadow write reached a unit");
      // Nothing queued or pending, and MAP_DIRTY still clear
      expect_read(REG_COMMIT_STATUS, 32'h0, OKAY);
      expect_write(20'h0002C, 32'h40, OKAY);
    end

    // Reset in the middle of a slow read, then a read in the first cycle after release
    expect_write(20'h00038, 32'hCAFE_F00D, OKAY);
    expect_write(20'h00030, 32'h7F, OKAY);
    stub_delay[REGP_CORR] = 100;
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = 20'h40040;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    repeat (20) @(negedge clk);
    check(!rvalid, "slow read answered early");
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(!awready && !wready && !arready, "handshake ready during reset");
      check(!bvalid && !rvalid && !irq && !commit.valid, "outputs active during reset");
      check(!reg_req[REGP_CORR].valid, "register request held through reset");
    end
    stub_delay[REGP_CORR] = 0;
    rst_n = 1'b1;
    arvalid = 1'b1;
    araddr = 20'h00000;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    check(rdata == 32'h4753_4258 && rresp == OKAY, "first read after reset");
    @(negedge clk);
    expect_read(20'h00038, 32'h0, OKAY);
    expect_read(20'h00030, 32'h0, OKAY);
    expect_read(20'h00018, 32'h0, OKAY);
    expect_read(20'h00034, 32'h0, OKAY);
    expect_read(20'h40040, stub_default(REGP_CORR, 20'h40040), OKAY);

    // A write in the first cycle after a core reset is taken and answered
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    send_write(REG_SCRATCH, 32'h600D_F00D);
    while (!bvalid) @(negedge clk);
    check(bresp == OKAY, "first write after reset refused");
    @(negedge clk);
    expect_read(REG_SCRATCH, 32'h600D_F00D, OKAY);

    finish_test();
  end

endmodule
