// ============================================================================
// gsb_port_regs.sv : port registers and frame counters
// ============================================================================

module gsb_port_regs
  import gsb_pkg::*;
#(
    parameter type         reg_req_t = gsb_reg_req_t,
    parameter type         reg_rsp_t = gsb_reg_rsp_t,
    parameter int unsigned LEVEL_W   = 8
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    // Status
    input logic locked,
    input logic in_reset,
    input logic synced,

    // Counter events from the assembler and the record admission
    input logic                       event_valid,
    input gsb_frame_end_t             event_end,
    input logic                       event_dropped,
    input logic           [      7:0] event_overruns,
    input logic                       event_truncated,
    input logic           [LEVEL_W:0] record_level,

    // One cycle when an ingress overrun counter moves
    output logic error_event,

    // Static settings
    output logic             rx_enable,
    output logic             tx_enable,
    output logic [LEN_W-1:0] max_length,
    output logic [     15:0] probe_type
);

  localparam int unsigned OFFSET_W = PORT_REG_LSB;
  localparam int unsigned CNT_W = 32;

  localparam logic [OFFSET_W-1:0] REG_CONTROL = 10'h000;
  localparam logic [OFFSET_W-1:0] REG_STATUS = 10'h004;
  localparam logic [OFFSET_W-1:0] REG_MAX_LENGTH = 10'h008;
  localparam logic [OFFSET_W-1:0] REG_PROBE_ETHERTYPE = 10'h00C;
  localparam logic [OFFSET_W-1:0] REG_FRAMES_LO = 10'h040;
  localparam logic [OFFSET_W-1:0] REG_FRAMES_HI = 10'h044;
  localparam logic [OFFSET_W-1:0] REG_GOOD_FRAMES_LO = 10'h048;
  localparam logic [OFFSET_W-1:0] REG_GOOD_FRAMES_HI = 10'h04C;
  localparam logic [OFFSET_W-1:0] REG_BYTES_LO = 10'h050;
  localparam logic [OFFSET_W-1:0] REG_BYTES_HI = 10'h054;
  localparam logic [OFFSET_W-1:0] REG_FCS_ERRORS = 10'h058;
  localparam logic [OFFSET_W-1:0] REG_RUNTS = 10'h05C;
  localparam logic [OFFSET_W-1:0] REG_OVERSIZE = 10'h060;
  localparam logic [OFFSET_W-1:0] REG_CODE_ERRORS = 10'h064;
  localparam logic [OFFSET_W-1:0] REG_PREAMBLE_ERRORS = 10'h068;
  localparam logic [OFFSET_W-1:0] REG_GAP_ERRORS = 10'h06C;
  localparam logic [OFFSET_W-1:0] REG_INGRESS_OVERRUNS = 10'h070;
  localparam logic [OFFSET_W-1:0] REG_INGRESS_TRUNCATED = 10'h074;
  localparam logic [OFFSET_W-1:0] REG_RECORD_PEAK = 10'h078;

  localparam logic [LEN_W-1:0] MAX_LENGTH_RESET = LEN_W'(1518);
  localparam logic [LEN_W-1:0] MAX_LENGTH_LIMIT = LEN_W'(MAX_FRAME);

  localparam int unsigned RX_ENABLE_BIT = 0;
  localparam int unsigned TX_ENABLE_BIT = 1;
  localparam int unsigned CLEAR_BIT = 8;

  typedef enum int unsigned {
    C_FCS,
    C_RUNT,
    C_OVERSIZE,
    C_CODE,
    C_PREAMBLE,
    C_GAP,
    C_OVERRUN,
    C_TRUNCATED,
    C_COUNT
  } counter_e;

  typedef enum int unsigned {
    W_FRAMES,
    W_GOOD,
    W_BYTES,
    W_COUNT
  } wide_e;

  // --------------------------------------------------------------------------
  // Event stage
  // --------------------------------------------------------------------------
  logic [CNT_W-1:0] add_q   [C_COUNT];
  logic [CNT_W-1:0] wadd_q  [W_COUNT];
  logic             clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < C_COUNT; c++) begin
        add_q[c] <= '0;
      end
      for (int c = 0; c < W_COUNT; c++) begin
        wadd_q[c] <= '0;
      end
    end else begin
      add_q[C_FCS] <= CNT_W'(event_valid && event_end.errors.bad_fcs);
      add_q[C_RUNT] <= CNT_W'(event_valid && event_end.errors.runt);
      add_q[C_OVERSIZE] <= CNT_W'(event_valid && event_end.errors.oversize);
      add_q[C_CODE]     <= CNT_W'(event_valid && (event_end.errors.code_error ||
                                                  event_end.errors.start_in_frame));
      add_q[C_PREAMBLE] <= CNT_W'(event_valid && event_end.errors.bad_preamble);
      add_q[C_GAP] <= event_valid ? CNT_W'(event_end.gap_errors) : '0;
      add_q[C_OVERRUN] <= CNT_W'(event_overruns) + CNT_W'(event_dropped);
      add_q[C_TRUNCATED] <= CNT_W'(event_truncated);
      wadd_q[W_FRAMES] <= CNT_W'(event_valid);
      wadd_q[W_GOOD] <= CNT_W'(event_valid && event_end.good);
      wadd_q[W_BYTES] <= event_valid ? CNT_W'(event_end.length) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Saturating 32-bit counters
  // --------------------------------------------------------------------------
  logic [CNT_W-1:0] count_q[C_COUNT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < C_COUNT; c++) begin
        count_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < C_COUNT; c++) begin
        logic [CNT_W:0] sum;
        sum = {1'b0, count_q[c]} + {1'b0, add_q[c]};
        if (clear_q) begin
          count_q[c] <= '0;
        end else begin
          count_q[c] <= sum[CNT_W] ? '1 : sum[CNT_W-1:0];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // 64-bit counters: low word add, carry into the high word next cycle
  // --------------------------------------------------------------------------
  logic [CNT_W-1:0] low_q  [W_COUNT];
  logic [CNT_W-1:0] high_q [W_COUNT];
  logic             carry_q[W_COUNT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < W_COUNT; c++) begin
        low_q[c]   <= '0;
        high_q[c]  <= '0;
        carry_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < W_COUNT; c++) begin
        logic [CNT_W:0] sum;
        sum = {1'b0, low_q[c]} + {1'b0, wadd_q[c]};
        if (clear_q) begin
          low_q[c]   <= '0;
          high_q[c]  <= '0;
          carry_q[c] <= 1'b0;
        end else begin
          low_q[c]   <= sum[CNT_W-1:0];
          carry_q[c] <= sum[CNT_W];
          high_q[c]  <= high_q[c] + CNT_W'(carry_q[c]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Record FIFO peak level and error event
  // --------------------------------------------------------------------------
  logic [LEVEL_W:0] peak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q      <= '0;
      error_event <= 1'b0;
    end else begin
      if (clear_q) begin
        peak_q <= '0;
      end else if (record_level > peak_q) begin
        peak_q <= record_level;
      end
      error_event <= add_q[C_OVERRUN] != '0 || add_q[C_TRUNCATED] != '0;
    end
  end

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  logic [OFFSET_W-1:0] offset;
  logic                access;
  logic                rsp_ready_q;
  logic                rsp_error_q;
  logic [   CNT_W-1:0] rsp_rdata_q;
  logic [   CNT_W-1:0] latch_q     [W_COUNT];
  logic [   CNT_W-1:0] read_data;
  logic                read_hit;
  logic                write_hit;
  logic                latch_en    [W_COUNT];
  logic                in_window;

  // Address bits above the eight port windows must be zero, so that no
  // offset of the block aliases onto a port register
  assign offset    = reg_req.addr[OFFSET_W-1:0];
  assign in_window = reg_req.addr[BLK_LSB-1:PORT_REG_LSB+PORT_W] == '0;
  assign access    = reg_req.valid && !rsp_ready_q;

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    write_hit = 1'b0;
    for (int c = 0; c < W_COUNT; c++) begin
      latch_en[c] = 1'b0;
    end
    unique case (offset)
      REG_CONTROL: begin
        read_data[RX_ENABLE_BIT] = rx_enable;
        read_data[TX_ENABLE_BIT] = tx_enable;
        write_hit                = 1'b1;
      end
      REG_STATUS: begin
        read_data[0] = locked;
        read_data[1] = in_reset;
        read_data[2] = synced;
      end
      REG_MAX_LENGTH: begin
        read_data = CNT_W'(max_length);
        write_hit = 1'b1;
      end
      REG_PROBE_ETHERTYPE: begin
        read_data = CNT_W'(probe_type);
        write_hit = 1'b1;
      end
      REG_FRAMES_LO: begin
        read_data          = low_q[W_FRAMES];
        latch_en[W_FRAMES] = 1'b1;
      end
      REG_FRAMES_HI:         read_data = latch_q[W_FRAMES];
      REG_GOOD_FRAMES_LO: begin
        read_data        = low_q[W_GOOD];
        latch_en[W_GOOD] = 1'b1;
      end
      REG_GOOD_FRAMES_HI:    read_data = latch_q[W_GOOD];
      REG_BYTES_LO: begin
        read_data         = low_q[W_BYTES];
        latch_en[W_BYTES] = 1'b1;
      end
      REG_BYTES_HI:          read_data = latch_q[W_BYTES];
      REG_FCS_ERRORS:        read_data = count_q[C_FCS];
      REG_RUNTS:             read_data = count_q[C_RUNT];
      REG_OVERSIZE:          read_data = count_q[C_OVERSIZE];
      REG_CODE_ERRORS:       read_data = count_q[C_CODE];
      REG_PREAMBLE_ERRORS:   read_data = count_q[C_PREAMBLE];
      REG_GAP_ERRORS:        read_data = count_q[C_GAP];
      REG_INGRESS_OVERRUNS:  read_data = count_q[C_OVERRUN];
      REG_INGRESS_TRUNCATED: read_data = count_q[C_TRUNCATED];
      REG_RECORD_PEAK:       read_data = CNT_W'(peak_q);
      default:               read_hit = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_ready_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
      rx_enable   <= 1'b1;
      tx_enable   <= 1'b1;
      max_length  <= MAX_LENGTH_RESET;
      probe_type  <= ETH_PROBE_DFLT;
      clear_q     <= 1'b0;
      for (int c = 0; c < W_COUNT; c++) begin
        latch_q[c] <= '0;
      end
    end else begin
      rsp_ready_q <= access;
      clear_q     <= 1'b0;
      if (access) begin
        if (reg_req.write) begin
          rsp_error_q <= !(write_hit && in_window);
          rsp_rdata_q <= '0;
          if (write_hit && in_window) begin
            unique case (offset)
              REG_CONTROL: begin
                rx_enable <= reg_req.wdata[RX_ENABLE_BIT];
                tx_enable <= reg_req.wdata[TX_ENABLE_BIT];
                clear_q   <= reg_req.wdata[CLEAR_BIT];
              end
              REG_MAX_LENGTH: begin
                max_length <= (reg_req.wdata > CNT_W'(MAX_LENGTH_LIMIT)) ?
                              MAX_LENGTH_LIMIT : reg_req.wdata[LEN_W-1:0];
              end
              REG_PROBE_ETHERTYPE: begin
                probe_type <= reg_req.wdata[15:0];
              end
              default: begin
              end
            endcase
          end
        end else begin
          rsp_error_q <= !(read_hit && in_window);
          rsp_rdata_q <= in_window ? read_data : '0;
          for (int c = 0; c < W_COUNT; c++) begin
            if (latch_en[c] && in_window) begin
              latch_q[c] <= high_q[c] + CNT_W'(carry_q[c]);
            end
          end
        end
      end
    end
  end

  assign reg_rsp.ready = rsp_ready_q;
  assign reg_rsp.error = rsp_error_q;
  assign reg_rsp.rdata = rsp_rdata_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_response_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ready_q |=> !rsp_ready_q);

  a_response_to_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ready_q |-> $past(reg_req.valid));

  a_max_length_limit :
  assert property (@(posedge clk) disable iff (!rst_n) max_length <= MAX_LENGTH_LIMIT);
`endif

endmodule
