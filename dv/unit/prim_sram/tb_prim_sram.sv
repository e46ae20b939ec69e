// ============================================================================
// tb_prim_sram.sv : RAM wrappers against an array model
// ============================================================================

module tb_prim_sram;

  timeunit 1ns; timeprecision 1ps;

  localparam int CONFIGS = 5;
  localparam int WORDS_LIST[CONFIGS] = '{300, 512, 200, 64, 40};
  localparam int WIDTH_LIST[CONFIGS] = '{40, 512, 100, 512, 300};
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  int   errors = 0;
  int   done = 0;

  always #1.0 clk = !clk;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam int WORDS = WORDS_LIST[g];
    localparam int WIDTH = WIDTH_LIST[g];
    localparam int AW = $clog2(WORDS);

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] value;
      for (int i = 0; i < WIDTH; i += 32) value = (value << 32) | WIDTH'($urandom());
      return value;
    endfunction

    // ------------------------------------------------------------------------
    // Single port
    // ------------------------------------------------------------------------
    logic             en;
    logic             we;
    logic [   AW-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;

    gsb_sram_1rw #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_single (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // ------------------------------------------------------------------------
    // One read, one write
    // ------------------------------------------------------------------------
    logic             ren;
    logic [   AW-1:0] raddr;
    logic [WIDTH-1:0] rdata2;
    logic             wen;
    logic [   AW-1:0] waddr;
    logic [WIDTH-1:0] wdata2;

    gsb_sram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_dual (
        .clk  (clk),
        .ren  (ren),
        .raddr(raddr),
        .rdata(rdata2),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata2)
    );

    // Models start unknown; only written words are compared
    logic [WIDTH-1:0] model_single[WORDS];
    logic [WIDTH-1:0] model_dual  [WORDS];
    bit               known_single[WORDS];
    bit               known_dual  [WORDS];

    initial begin
      automatic bit               read_pending = 1'b0;
      automatic bit               read_known = 1'b0;
      automatic logic [WIDTH-1:0] read_expected;
      automatic bit               read2_pending = 1'b0;
      automatic bit               read2_known = 1'b0;
      automatic logic [WIDTH-1:0] read2_expected;
      automatic int               reads = 0;
      automatic int               collisions = 0;
      automatic int               hot;

      en  = 1'b0;
      ren = 1'b0;
      wen = 1'b0;
      @(negedge clk);

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        // read data of the previous cycle
        if (read_pending && read_known) begin
          check(rdata == read_expected, $sformatf("1rw %0dx%0d read data", WORDS, WIDTH));
          reads++;
        end
        if (read2_pending && read2_known) begin
          check(rdata2 == read2_expected, $sformatf("1r1w %0dx%0d read data", WORDS, WIDTH));
          reads++;
        end

        // a few hot addresses make reads of written words and collisions likely
        hot   = $urandom_range(0, 7);

        en    = ($urandom_range(0, 3) != 0);
        we    = 1'($urandom_range(0, 1));
        addr  = AW'(($urandom_range(0, 1) == 0) ? hot : $urandom_range(0, WORDS - 1));
        wdata = random_word();
        read_pending = en && !we;
        read_known = known_single[addr];
        read_expected = model_single[addr];
        if (en && we) begin
          model_single[addr] = wdata;
          known_single[addr] = 1'b1;
        end

        ren    = 1'($urandom_range(0, 1));
        wen    = 1'($urandom_range(0, 1));
        raddr  = AW'(($urandom_range(0, 1) == 0) ? hot : $urandom_range(0, WORDS - 1));
        waddr  = ($urandom_range(0, 3) == 0) ? raddr : AW'($urandom_range(0, WORDS - 1));
        wdata2 = random_word();
        read2_pending = ren;
        read2_known = known_dual[raddr];
        read2_expected = model_dual[raddr];
        if (ren && wen && raddr == waddr && known_dual[raddr]) collisions++;
        if (wen) begin
          model_dual[waddr] = wdata2;
          known_dual[waddr] = 1'b1;
        end
        @(negedge clk);
      end

      check(reads > CYCLES / 2 && collisions > CYCLES / 100, "too few reads or collisions");
      $display("%0dx%0d: %0d reads checked, %0d same-address read-write", WORDS, WIDTH, reads,
               collisions);
      done++;
    end
  end

  initial begin
    repeat (CYCLES + 100) @(posedge clk);
    if (done < CONFIGS) begin
      $display("ERROR watchdog expired");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
