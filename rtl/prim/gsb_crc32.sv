// ============================================================================
// gsb_crc32.sv : Ethernet CRC-32, 64 bits per cycle
// ============================================================================

module gsb_crc32 (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic        in_sof,
    input  logic [63:0] in_data,
    input  logic [ 3:0] in_bytes,
    output logic        out_valid,
    output logic [31:0] out_crc,
    output logic        out_residue_ok
);

  localparam int LANES = 8;
  localparam int DATA_WIDTH = 64;
  localparam int CRC_WIDTH = 32;
  localparam int LANE_WIDTH = 8;
  localparam logic [CRC_WIDTH-1:0] POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [CRC_WIDTH-1:0] INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_WIDTH-1:0] RESIDUE = 32'hDEBB_20E3;

  typedef logic [CRC_WIDTH-1:0] crc_t;
  typedef logic [LANES-1:0][CRC_WIDTH-1:0][CRC_WIDTH-1:0] state_table_t;
  typedef logic [LANES-1:0][CRC_WIDTH-1:0][DATA_WIDTH-1:0] data_table_t;
  typedef logic [LANES-1:0][CRC_WIDTH-1:0] init_table_t;

  // --------------------------------------------------------------------------
  // XOR matrices
  // --------------------------------------------------------------------------
  // Bit-serial reference, LSB of the data first, only used at elaboration
  function automatic crc_t advance(crc_t state, logic [DATA_WIDTH-1:0] data, int bits);
    logic feedback;
    for (int i = 0; i < DATA_WIDTH; i++) begin
      if (i < bits) begin
        feedback = state[0] ^ data[i];
        state    = state >> 1;
        if (feedback) begin
          state = state ^ POLY_REFLECTED;
        end
      end
    end
    return state;
  endfunction

  // Entry [k][i] selects the state bits that feed bit i after k+1 bytes
  function automatic state_table_t build_state_table();
    state_table_t table_out;
    crc_t         column;
    for (int k = 0; k < LANES; k++) begin
      for (int j = 0; j < CRC_WIDTH; j++) begin
        column = advance(crc_t'(1) << j, '0, LANE_WIDTH * (k + 1));
        for (int i = 0; i < CRC_WIDTH; i++) begin
          table_out[k][i][j] = column[i];
        end
      end
    end
    return table_out;
  endfunction

  // Entry [k][i] selects the data bits that feed bit i after k+1 bytes
  function automatic data_table_t build_data_table();
    data_table_t table_out;
    crc_t        column;
    for (int k = 0; k < LANES; k++) begin
      for (int j = 0; j < DATA_WIDTH; j++) begin
        column = advance('0, DATA_WIDTH'(1) << j, LANE_WIDTH * (k + 1));
        for (int i = 0; i < CRC_WIDTH; i++) begin
          table_out[k][i][j] = column[i];
        end
      end
    end
    return table_out;
  endfunction

  // Entry [k] is the state after k+1 bytes of zero from the initial value
  function automatic init_table_t build_init_table();
    init_table_t table_out;
    for (int k = 0; k < LANES; k++) begin
      table_out[k] = advance(INIT, '0, LANE_WIDTH * (k + 1));
    end
    return table_out;
  endfunction

  localparam state_table_t STATE_TABLE = build_state_table();
  localparam data_table_t DATA_TABLE = build_data_table();
  localparam init_table_t INIT_TABLE = build_init_table();

  // --------------------------------------------------------------------------
  // Stage 1: data term for the word's byte count
  // --------------------------------------------------------------------------
  logic [2:0] lane;
  crc_t       data_term      [LANES];
  logic       stage1_valid_q;
  logic       stage1_sof_q;
  logic [2:0] stage1_lane_q;
  crc_t       stage1_data_q;

  assign lane = 3'(in_bytes - 4'd1);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < CRC_WIDTH; i++) begin
        data_term[k][i] = ^(DATA_TABLE[k][i] & in_data);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage1_sof_q  <= in_sof;
      stage1_lane_q <= lane;
      stage1_data_q <= data_term[lane];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: state recurrence
  // --------------------------------------------------------------------------
  crc_t state_term  [LANES];
  crc_t state_next;
  crc_t crc_q;
  logic out_valid_q;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < CRC_WIDTH; i++) begin
        state_term[k][i] = ^(STATE_TABLE[k][i] & crc_q);
      end
    end
  end

  assign state_next = (stage1_sof_q ? INIT_TABLE[stage1_lane_q] : state_term[stage1_lane_q])
                    ^ stage1_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q       <= INIT;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= stage1_valid_q;
      if (stage1_valid_q) begin
        crc_q <= state_next;
      end
    end
  end

  assign out_valid      = out_valid_q;
  assign out_crc        = ~crc_q;
  assign out_residue_ok = (crc_q == RESIDUE);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_byte_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_bytes >= 4'd1 && in_bytes <= 4'(LANES));

  a_output_follows_input :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, 2));
`endif

endmodule
