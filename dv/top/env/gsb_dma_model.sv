// ============================================================================
// gsb_dma_model.sv : record and tick-order pair reference classes
// ============================================================================

// ----------------------------------------------------------------------------
// Tick and order pair for the record tests
// ----------------------------------------------------------------------------

class gsb_pair_item;
  localparam real LatencyNs[4] = '{1000.0, 2000.0, 4000.0, 6000.0};

  rand int unsigned group;
  rand int unsigned tick_port;
  rand int unsigned order_port;
  rand int unsigned latency_step;
  rand int unsigned jitter;
  int unsigned      groups_mask   = 15;

  constraint c_group {
    group inside {[1 : 4]};
    ((groups_mask >> (group - 1)) & 1) == 1;
  }

  constraint c_ports {
    tick_port < 8;
    order_port < 8;
    order_port != tick_port;
  }

  // Latencies keep 600 ns away from each other, so a threshold between two
  // steps never meets a sample
  constraint c_latency {
    latency_step < 4;
    jitter <= 400;
  }

  function real latency();
    return LatencyNs[latency_step] + real'(jitter);
  endfunction
endclass

// ----------------------------------------------------------------------------
// DMA record
// ----------------------------------------------------------------------------

class gsb_record;
  logic [63:0] words[4];

  function new(logic [63:0] w0 = '0, logic [63:0] w1 = '0, logic [63:0] w2 = '0,
               logic [63:0] w3 = '0);
    words = '{w0, w1, w2, w3};
  endfunction

  function int latency();
    return int'($signed(words[0][31:0]));
  endfunction
  function int source();
    return int'(words[0][36:32]);
  endfunction
  function int gen();
    return int'(words[0][47:40]);
  endfunction
  function int start_gen();
    return int'(words[0][55:48]);
  endfunction
  function bit step();
    return words[0][56];
  endfunction
  function bit start_locked();
    return words[0][57];
  endfunction
  function bit end_locked();
    return words[0][58];
  endfunction
  function bit probe();
    return words[0][59];
  endfunction
  function logic [63:0] wall();
    return words[1];
  endfunction
  function int start_tag();
    return int'(words[2][7:0]);
  endfunction
  function int end_tag();
    return int'(words[2][15:8]);
  endfunction
  function int start_port();
    return int'(words[2][18:16]);
  endfunction
  function int end_port();
    return int'(words[2][21:19]);
  endfunction
  function int end_epoch();
    return int'(words[2][23:22]);
  endfunction
  function int interval();
    return int'(words[2][39:24]);
  endfunction
  function longint seq();
    return longint'(words[3][31:0]);
  endfunction
  function longint number();
    return longint'(words[3][63:32]);
  endfunction

  // Bits the record table leaves unlisted
  function bit spare_bits_zero();
    return words[0][39:37] == 0 && words[0][63:60] == 0 && words[2][63:40] == 0;
  endfunction

  function string image();
    return $sformatf(
        "src %0d lat %0d gen %0d/%0d step %0d lock %0d/%0d ports %0d/%0d tags %0d/%0d int %0d seq %0d num %0d",
        source(),
        latency(),
        start_gen(),
        gen(),
        step(),
        start_locked(),
        end_locked(),
        start_port(),
        end_port(),
        start_tag(),
        end_tag(),
        interval(),
        seq(),
        number()
    );
  endfunction
endclass
