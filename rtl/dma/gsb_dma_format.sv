// ============================================================================
// gsb_dma_format.sv : record fields and wall time of each request
// ============================================================================

module gsb_dma_format
  import gsb_pkg::*;
  import gsb_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gsb_time_t    wall_offset[2**EPOCH_W],
    input logic         dma_valid,
    input gsb_dma_req_t dma_req,

    output logic                record_valid,
    output logic [  RING_W-1:0] record_ring,
    output logic [RECORD_W-1:0] record         // record number field left zero
);

  localparam int unsigned ADD_STAGES = 3;
  localparam int unsigned WALL_W = 64;

  logic                           request_valid_q;
  gsb_dma_req_t                   request_q;
  logic         [     WALL_W-1:0] offset_q;
  logic         [ ADD_STAGES-1:0] add_valid_q;
  gsb_dma_req_t                   add_request_q   [ADD_STAGES];
  logic         [     WALL_W-1:0] wall_time;
  gsb_sample_t                    sample;
  logic         [HIST_WORD_W-1:0] word            [         4];

  // --------------------------------------------------------------------------
  // Epoch offset
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= dma_valid;
    end
  end

  always_ff @(posedge clk) begin
    request_q <= dma_req;
    offset_q  <= wall_offset[dma_req.sample.end_ts.epoch][WALL_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Wall time
  // --------------------------------------------------------------------------

  // Only bits [63:0] of the 80-bit sum reach the record, and the upper bits
  // cannot carry into them.
  gsb_time_add #(
      .WIDTH   (WALL_W),
      .SEGMENTS(ADD_STAGES)
  ) u_wall_add (
      .clk     (clk),
      .rst_n   (rst_n),
      .a       (request_q.sample.end_ts.u[WALL_W-1:0]),
      .b       (offset_q),
      .carry_in(1'b0),
      .sum     (wall_time)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= '0;
    end else begin
      add_valid_q <= {add_valid_q[ADD_STAGES-2:0], request_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    add_request_q[0] <= request_q;
    for (int s = 1; s < ADD_STAGES; s++) begin
      add_request_q[s] <= add_request_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Record words
  // --------------------------------------------------------------------------

  assign sample = add_request_q[ADD_STAGES-1].sample;

  always_comb begin
    word[0]        = '0;
    word[0][31:0]  = sample.latency;
    word[0][36:32] = sample.source;
    word[0][47:40] = sample.gen;
    word[0][55:48] = sample.start_gen;
    word[0][56]    = sample.step;
    word[0][57]    = sample.start_locked;
    word[0][58]    = sample.end_locked;
    word[0][59]    = sample.source >= SOURCE_W'(PROBE_SOURCE0);

    word[1]        = wall_time;

    word[2]        = '0;
    word[2][7:0]   = sample.start_tag;
    word[2][15:8]  = sample.end_tag;
    word[2][18:16] = sample.start_port;
    word[2][21:19] = sample.end_port;
    word[2][23:22] = sample.end_ts.epoch;
    word[2][39:24] = add_request_q[ADD_STAGES-1].interval;

    word[3]        = '0;
    word[3][31:0]  = sample.seq;
  end

  assign record_valid = add_valid_q[ADD_STAGES-1];
  assign record_ring  = add_request_q[ADD_STAGES-1].ring;
  assign record       = {word[3], word[2], word[1], word[0]};

  logic unused_fields;
  assign unused_fields = ^{request_q.sample.end_ts.u[TIME_W-1:WALL_W], sample.end_ts.u,
                           sample.end_ts.locked};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned LATENCY = ADD_STAGES + 1;

  logic         [$clog2(LATENCY+1)-1:0] settled_q;
  gsb_sample_t                          input_sample;
  logic         [         RECORD_W-1:0] fields_expected;
  logic         [           WALL_W-1:0] wall_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != ($clog2(LATENCY + 1))'(LATENCY)) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // Record layout with the wall time and record number left zero
  assign input_sample    = dma_req.sample;
  assign fields_expected = {
    32'b0,
    input_sample.seq,
    24'b0,
    dma_req.interval,
    input_sample.end_ts.epoch,
    input_sample.end_port,
    input_sample.start_port,
    input_sample.end_tag,
    input_sample.start_tag,
    64'b0,
    4'b0,
    input_sample.source >= SOURCE_W'(PROBE_SOURCE0),
    input_sample.end_locked,
    input_sample.start_locked,
    input_sample.step,
    input_sample.start_gen,
    input_sample.gen,
    3'b0,
    input_sample.source,
    input_sample.latency
  };
  assign wall_expected = input_sample.end_ts.u[WALL_W-1:0] +
      wall_offset[input_sample.end_ts.epoch][WALL_W-1:0];

  a_record_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q == ($clog2(LATENCY + 1))'(LATENCY) |-> record_valid == $past(dma_valid, LATENCY));

  a_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> record_ring == $past(dma_req.ring, LATENCY) &&
      {record[RECORD_W-1:2*HIST_WORD_W], HIST_WORD_W'(0), record[HIST_WORD_W-1:0]} ==
      $past(fields_expected, LATENCY));

  a_record_wall_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> record[2*HIST_WORD_W-1:HIST_WORD_W] == $past(wall_expected, LATENCY));
`endif

endmodule
