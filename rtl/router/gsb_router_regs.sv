// ============================================================================
// gsb_router_regs.sv : sample router registers, shadow maps and slots
// ============================================================================

module gsb_router_regs
  import gsb_pkg::*;
  import gsb_router_pkg::*;
#(
    parameter type reg_req_t   = gsb_reg_req_t,
    parameter type reg_rsp_t   = gsb_reg_rsp_t,
    parameter int  NUM_SOURCES = 24,
    parameter int  NUM_RINGS   = 4
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t             reg_req,
    output reg_rsp_t             reg_rsp,
    input  logic                 commit_valid,
    input  logic     [GEN_W-1:0] commit_gen,

    output gsb_route_map_t                  map_slot       [NUM_SLOTS][NUM_SOURCES],
    output gsb_threshold_t                  threshold_slot [NUM_SLOTS][  NUM_RINGS],
    output logic           [REG_DATA_W-1:0] interval_period,
    output logic                            swap_command,

    input logic [ COUNT_NUM-1:0] count_events,
    input logic [REG_DATA_W-1:0] status_word
);

  localparam int unsigned SOURCE_SEL_W = $clog2(NUM_SOURCES);
  localparam int unsigned RING_SEL_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;

  localparam int unsigned CONTROL_CLEAR_BIT = 0;
  localparam int unsigned CONTROL_SWAP_BIT = 1;

  gsb_route_map_t                       map_shadow_q         [NUM_SOURCES];
  gsb_threshold_t                       threshold_shadow_q   [  NUM_RINGS];
  gsb_route_map_t                       map_slot_q           [  NUM_SLOTS] [NUM_SOURCES];
  gsb_threshold_t                       threshold_slot_q     [  NUM_SLOTS] [  NUM_RINGS];
  logic           [     REG_DATA_W-1:0] period_q;
  logic           [     REG_DATA_W-1:0] counter_q            [  COUNT_NUM];

  reg_rsp_t                             rsp_q;
  logic                                 access;
  logic                                 write;
  logic           [ROUTER_OFFSET_W-1:0] word_offset;
  logic                                 error;
  logic           [     REG_DATA_W-1:0] rdata;
  logic                                 clear;
  logic                                 swap_command_q;

  logic                                 map_hit;
  logic                                 threshold_hit;
  logic                                 active_map_hit;
  logic                                 active_threshold_hit;
  logic           [   SOURCE_SEL_W-1:0] source_sel;
  logic           [     RING_SEL_W-1:0] ring_sel;
  logic           [         SLOT_W-1:0] slot_sel;

  function automatic logic [REG_DATA_W-1:0] map_word(gsb_route_map_t map);
    logic [REG_DATA_W-1:0] word;
    word                       = '0;
    word[MAP_HIST_LSB+:HIST_W] = map.hist;
    word[MAP_HIST_EN_BIT]      = map.hist_enable;
    word[MAP_RING_LSB+:RING_W] = map.ring;
    word[MAP_RING_EN_BIT]      = map.ring_enable;
    return word;
  endfunction

  function automatic gsb_route_map_t word_map(logic [REG_DATA_W-1:0] word);
    gsb_route_map_t map;
    map.hist        = word[MAP_HIST_LSB+:HIST_W];
    map.hist_enable = word[MAP_HIST_EN_BIT];
    map.ring        = word[MAP_RING_LSB+:RING_W];
    map.ring_enable = word[MAP_RING_EN_BIT];
    return map;
  endfunction

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  // The request is held until the cycle after the response, so a request is
  // new only while no response is being given.
  assign access      = reg_req.valid && !rsp_q.ready;
  assign write       = reg_req.write;
  assign word_offset = reg_req.addr[ROUTER_OFFSET_W-1:0];
  assign source_sel  = word_offset[2+:SOURCE_SEL_W];
  assign ring_sel    = word_offset[2+:RING_SEL_W];
  assign slot_sel    = word_offset[ROUTER_SLOT_STRIDE_LSB+:SLOT_W];

  always_comb begin
    map_hit              = 1'b0;
    threshold_hit        = 1'b0;
    active_map_hit       = 1'b0;
    active_threshold_hit = 1'b0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (word_offset == ROUTER_MAP_BASE + ROUTER_OFFSET_W'(4 * s)) begin
        map_hit = 1'b1;
      end
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (word_offset == ROUTER_THRESHOLD_BASE + ROUTER_OFFSET_W'(4 * r)) begin
        threshold_hit = 1'b1;
      end
    end
    for (int n = 0; n < NUM_SLOTS; n++) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (word_offset == ROUTER_ACTIVE_BASE + ROUTER_OFFSET_W'((n << ROUTER_SLOT_STRIDE_LSB) + 4 * s)) begin
          active_map_hit = 1'b1;
        end
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (word_offset == ROUTER_ACTIVE_BASE +
                ROUTER_OFFSET_W'((n << ROUTER_SLOT_STRIDE_LSB) + (1 << ROUTER_THRESHOLD_SEL) + 4 * r)) begin
          active_threshold_hit = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data and errors
  // --------------------------------------------------------------------------

  always_comb begin
    error = 1'b0;
    rdata = '0;
    if (map_hit) begin
      rdata = map_word(map_shadow_q[source_sel]);
    end else if (threshold_hit) begin
      rdata = REG_DATA_W'(threshold_shadow_q[ring_sel]);
    end else if (active_map_hit) begin
      rdata = map_word(map_slot_q[slot_sel][source_sel]);
      error = write;
    end else if (active_threshold_hit) begin
      rdata = REG_DATA_W'(threshold_slot_q[slot_sel][ring_sel]);
      error = write;
    end else begin
      unique case (word_offset)
        ROUTER_CONTROL:         rdata = '0;
        ROUTER_INTERVAL_PERIOD: rdata = period_q;
        ROUTER_STATUS: begin
          rdata = status_word;
          error = write;
        end
        ROUTER_SAMPLES: begin
          rdata = counter_q[COUNT_SAMPLES];
          error = write;
        end
        ROUTER_HIST_SAMPLES: begin
          rdata = counter_q[COUNT_HIST_SAMPLES];
          error = write;
        end
        ROUTER_DMA_SAMPLES: begin
          rdata = counter_q[COUNT_DMA_SAMPLES];
          error = write;
        end
        ROUTER_BELOW_THRESHOLD: begin
          rdata = counter_q[COUNT_BELOW_THRESHOLD];
          error = write;
        end
        ROUTER_UNMAPPED: begin
          rdata = counter_q[COUNT_UNMAPPED];
          error = write;
        end
        ROUTER_SWAPS: begin
          rdata = counter_q[COUNT_SWAPS];
          error = write;
        end
        ROUTER_SWAP_CONFLICTS: begin
          rdata = counter_q[COUNT_SWAP_CONFLICTS];
          error = write;
        end
        default:                error = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= access;
      rsp_q.error <= access && error;
      rsp_q.rdata <= (access && !write) ? rdata : '0;
    end
  end

  assign reg_rsp = rsp_q;

  // --------------------------------------------------------------------------
  // Live registers
  // --------------------------------------------------------------------------

  assign clear        = access && write && !error && (word_offset == ROUTER_CONTROL) &&
      reg_req.wdata[CONTROL_CLEAR_BIT];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_command_q <= 1'b0;
    end else begin
      swap_command_q <= access && write && !error && (word_offset == ROUTER_CONTROL) &&
          reg_req.wdata[CONTROL_SWAP_BIT];
    end
  end

  assign swap_command = swap_command_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
    end else if (access && write && word_offset == ROUTER_INTERVAL_PERIOD) begin
      period_q <= reg_req.wdata;
    end
  end

  assign interval_period = period_q;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < COUNT_NUM; c++) begin
        counter_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < COUNT_NUM; c++) begin
        if (clear) begin
          counter_q[c] <= '0;
        end else if (count_events[c] && counter_q[c] != '1) begin
          counter_q[c] <= counter_q[c] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shadow settings and commit copy
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        map_shadow_q[s] <= '0;
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        threshold_shadow_q[r] <= '0;
      end
    end else if (access && write) begin
      if (map_hit) begin
        map_shadow_q[source_sel] <= word_map(reg_req.wdata);
      end
      if (threshold_hit) begin
        threshold_shadow_q[ring_sel] <= gsb_threshold_t'(reg_req.wdata);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_SLOTS; n++) begin
        for (int s = 0; s < NUM_SOURCES; s++) begin
          map_slot_q[n][s] <= '0;
        end
        for (int r = 0; r < NUM_RINGS; r++) begin
          threshold_slot_q[n][r] <= '0;
        end
      end
    end else if (commit_valid) begin
      map_slot_q[gen_slot(commit_gen)]       <= map_shadow_q;
      threshold_slot_q[gen_slot(commit_gen)] <= threshold_shadow_q;
    end
  end

  assign map_slot       = map_slot_q;
  assign threshold_slot = threshold_slot_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_response_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_q.ready |=> !rsp_q.ready);

  a_response_only_to_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_q.ready |-> $past(reg_req.valid));

  a_decode_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {map_hit, threshold_hit, active_map_hit, active_threshold_hit}
  ));
`endif

endmodule
