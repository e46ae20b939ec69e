// ============================================================================
// gsb_prbs.sv : PRBS7/15/23/31 step, 64 bits per word
// ============================================================================

module gsb_prbs (
    input  logic [ 1:0] mode,
    input  logic [30:0] state,
    input  logic [63:0] rx_data,
    output logic [63:0] gen_data,
    output logic [30:0] gen_state,
    output logic [63:0] rx_error,
    output logic [30:0] rx_state
);

  localparam int MODES = 4;
  localparam int STATE_WIDTH = 31;
  localparam int WORD_WIDTH = 64;

  // Polynomial x^ORDER + x^TAP + 1 per mode, in mode order 7, 15, 23, 31
  localparam int ORDER[MODES] = '{7, 15, 23, 31};
  localparam int TAP[MODES] = '{6, 14, 18, 28};

  typedef logic [STATE_WIDTH-1:0] state_t;
  typedef logic [MODES-1:0][WORD_WIDTH-1:0][STATE_WIDTH-1:0] data_table_t;
  typedef logic [MODES-1:0][STATE_WIDTH-1:0][STATE_WIDTH-1:0] state_table_t;

  // --------------------------------------------------------------------------
  // XOR matrices
  // --------------------------------------------------------------------------
  // Sequence bits as masks over the state: history[STATE_WIDTH-1-j] is the
  // (j+1)-th most recent bit, history[STATE_WIDTH+k] is output bit k.
  function automatic data_table_t build_data_table();
    data_table_t table_out;
    state_t      history   [STATE_WIDTH+WORD_WIDTH];
    for (int m = 0; m < MODES; m++) begin
      for (int j = 0; j < STATE_WIDTH; j++) begin
        history[STATE_WIDTH-1-j] = (j < ORDER[m]) ? state_t'(1) << j : '0;
      end
      for (int k = 0; k < WORD_WIDTH; k++) begin
        history[STATE_WIDTH+k] = history[STATE_WIDTH+k-ORDER[m]] ^ history[STATE_WIDTH+k-TAP[m]];
        table_out[m][k] = history[STATE_WIDTH+k];
      end
    end
    return table_out;
  endfunction

  localparam data_table_t DATA_TABLE = build_data_table();

  // The state after a word holds its last ORDER bits, newest in bit 0
  function automatic state_table_t build_state_table();
    state_table_t table_out;
    for (int m = 0; m < MODES; m++) begin
      for (int j = 0; j < STATE_WIDTH; j++) begin
        table_out[m][j] = (j < ORDER[m]) ? DATA_TABLE[m][WORD_WIDTH-1-j] : '0;
      end
    end
    return table_out;
  endfunction

  localparam state_table_t STATE_TABLE = build_state_table();

  // --------------------------------------------------------------------------
  // Generator step
  // --------------------------------------------------------------------------
  logic   [WORD_WIDTH-1:0] mode_data [MODES];
  state_t                  mode_state[MODES];

  always_comb begin
    for (int m = 0; m < MODES; m++) begin
      for (int k = 0; k < WORD_WIDTH; k++) begin
        mode_data[m][k] = ^(DATA_TABLE[m][k] & state);
      end
      for (int j = 0; j < STATE_WIDTH; j++) begin
        mode_state[m][j] = ^(STATE_TABLE[m][j] & state);
      end
    end
  end

  assign gen_data  = mode_data[mode];
  assign gen_state = mode_state[mode];

  // --------------------------------------------------------------------------
  // Checker step
  // --------------------------------------------------------------------------
  state_t seed_state[MODES];

  always_comb begin
    for (int m = 0; m < MODES; m++) begin
      for (int j = 0; j < STATE_WIDTH; j++) begin
        seed_state[m][j] = (j < ORDER[m]) ? rx_data[WORD_WIDTH-1-j] : 1'b0;
      end
    end
  end

  assign rx_error = rx_data ^ gen_data;
  assign rx_state = seed_state[mode];

endmodule
