// ============================================================================
// tb_prim_prbs.sv : PRBS step against bit-serial LFSR models
// ============================================================================

module tb_prim_prbs;

  timeunit 1ns; timeprecision 1ps;

  localparam int MODES = 4;
  localparam int ORDER[MODES] = '{7, 15, 23, 31};
  localparam int TAP[MODES] = '{6, 14, 18, 28};
  localparam int WORDS_PER_MODE = 5000;

  logic [ 1:0] mode;
  logic [30:0] state;
  logic [63:0] rx_data;
  logic [63:0] gen_data;
  logic [30:0] gen_state;
  logic [63:0] rx_error;
  logic [30:0] rx_state;
  int          errors = 0;

  gsb_prbs u_dut (
      .mode     (mode),
      .state    (state),
      .rx_data  (rx_data),
      .gen_data (gen_data),
      .gen_state(gen_state),
      .rx_error (rx_error),
      .rx_state (rx_state)
  );

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR mode %0d: %s", mode, what);
    end
  endtask

  // --------------------------------------------------------------------------
  // Bit-serial Fibonacci LFSR, x^ORDER + x^TAP + 1, output = feedback bit
  // --------------------------------------------------------------------------
  // history[0] is the most recent bit
  bit history[$];

  function automatic bit next_bit(int m);
    bit value = history[ORDER[m]-1] ^ history[TAP[m]-1];
    history.push_front(value);
    history = history[0:30];
    return value;
  endfunction

  function automatic logic [63:0] next_word(int m);
    logic [63:0] word;
    for (int k = 0; k < 64; k++) word[k] = next_bit(m);
    return word;
  endfunction

  function automatic logic [30:0] model_state(int m);
    logic [30:0] value = '0;
    for (int j = 0; j < ORDER[m]; j++) value[j] = history[j];
    return value;
  endfunction

  function automatic void seed_model(int m);
    history.delete();
    for (int j = 0; j < 31; j++) history.push_back(1'($urandom()));
    history[$urandom_range(0, ORDER[m]-1)] = 1'b1;
  endfunction

  // Period of the model from an arbitrary seed; maximal-length when 2^N - 1
  function automatic int model_period(int m);
    logic [30:0] start;
    int          period = 0;
    seed_model(m);
    start = model_state(m);
    do begin
      void'(next_bit(m));
      period++;
    end while (model_state(
        m
    ) != start && period < (1 << ORDER[m]));
    return period;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  initial begin
    automatic int          injected;
    automatic int          counted;
    automatic int          seeded_words;
    automatic logic [63:0] expected;
    automatic logic [63:0] flips;

    // the model itself: maximal length for the two short polynomials
    check(model_period(0) == 127, "PRBS7 model period");
    check(model_period(1) == 32767, "PRBS15 model period");

    for (int m = 0; m < MODES; m++) begin
      mode    = 2'(m);
      rx_data = '0;

      // generator: the state register of the design is emulated here
      seed_model(m);
      state = model_state(m);
      for (int w = 0; w < WORDS_PER_MODE; w++) begin
        expected = next_word(m);
        #1;
        check(gen_data == expected, $sformatf(
              "word %0d: %016h, expected %016h", w, gen_data, expected));
        check(gen_state == model_state(m), $sformatf(
              "word %0d: state %08h, expected %08h", w, gen_state, model_state(m)));
        state = gen_state;
      end

      // checker: seed from a clean word, then count injected flips
      seed_model(m);
      injected = 0;
      counted  = 0;
      rx_data  = next_word(m);
      state    = '0;
      #1;
      check(rx_state == model_state(m), "seed state");
      state = rx_state;
      seeded_words = 0;
      for (int w = 0; w < WORDS_PER_MODE; w++) begin
        expected = next_word(m);
        flips    = '0;
        if ($urandom_range(0, 3) == 0) begin
          repeat ($urandom_range(1, 4)) flips[$urandom_range(0, 63)] = 1'b1;
        end
        if (w % 997 == 996) flips = '1;
        injected += $countones(flips);
        rx_data = expected ^ flips;
        #1;
        check(rx_error == flips, $sformatf(
              "word %0d: error vector %016h, injected %016h", w, rx_error, flips));
        counted += $countones(rx_error);
        if (flips == '0) begin
          check(rx_state == model_state(m), "seed state from a clean word");
          seeded_words++;
        end
        state = gen_state;
      end
      check(counted == injected, $sformatf("counted %0d errors, injected %0d", counted, injected));
      check(injected > WORDS_PER_MODE / 4 && seeded_words > WORDS_PER_MODE / 2,
            "too few injected errors or clean words");
      $display("mode %0d: %0d errors injected and counted %0d", m, injected, counted);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #1ms;
    $display("TEST FAILED watchdog expired");
    $fatal(1);
  end

endmodule
