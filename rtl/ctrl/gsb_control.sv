// ============================================================================
// gsb_control.sv : register decode, control registers and commit
// ============================================================================

module gsb_control
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [ AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    input  logic [  REG_DATA_W-1:0] s_axil_wdata,
    // Byte strobes are ignored because every register is written whole
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [REG_DATA_W/8-1:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    output logic [             1:0] s_axil_bresp,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    input  logic [ AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,
    output logic [  REG_DATA_W-1:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,

    // Register bus fan-out
    output reg_req_t reg_req[REGP_COUNT],
    input  reg_rsp_t reg_rsp[REGP_COUNT],

    // Commit and drain
    output gsb_commit_t                 commit,
    output logic        [    GEN_W-1:0] generation,
    input  logic                        barrier_done,
    output logic                        barrier_pending,
    input  logic        [NUM_SLOTS-1:0] slot_busy,
    input  logic                        scan_busy,
    output logic        [    GEN_W-1:0] live_floor,
    output logic                        map_queued,

    // Interrupts
    input  gsb_irq_src_t irq_src,
    output logic         irq
);

  localparam int unsigned AGE_W = 16;
  localparam int unsigned IRQ_W = $bits(gsb_irq_src_t);
  localparam int unsigned TARGET_W = $clog2(REGP_COUNT);
  localparam int unsigned TIMER_W = $clog2(REG_TIMEOUT + 1);
  localparam int unsigned OFFSET_W = 16;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h4753_4258;
  localparam logic [REG_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Control register offsets
  localparam logic [OFFSET_W-1:0] REG_ID = 16'h0000;
  localparam logic [OFFSET_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [OFFSET_W-1:0] REG_CONFIG0 = 16'h0008;
  localparam logic [OFFSET_W-1:0] REG_CONFIG1 = 16'h000C;
  localparam logic [OFFSET_W-1:0] REG_COMMIT = 16'h0010;
  localparam logic [OFFSET_W-1:0] REG_COMMIT_STATUS = 16'h0014;
  localparam logic [OFFSET_W-1:0] REG_GENERATION = 16'h0018;
  localparam logic [OFFSET_W-1:0] REG_LATENCY = 16'h001C;
  localparam logic [OFFSET_W-1:0] REG_LATENCY_MAX = 16'h0020;
  localparam logic [OFFSET_W-1:0] REG_CONTROL = 16'h0024;
  localparam logic [OFFSET_W-1:0] REG_COMMIT_COUNT = 16'h0028;
  localparam logic [OFFSET_W-1:0] REG_IRQ_STATUS = 16'h002C;
  localparam logic [OFFSET_W-1:0] REG_IRQ_ENABLE = 16'h0030;
  localparam logic [OFFSET_W-1:0] REG_ERROR_STATUS = 16'h0034;
  localparam logic [OFFSET_W-1:0] REG_SCRATCH = 16'h0038;

  // Map registers of the router (MAP) and histogram engine (MAP_CONFIG, MAP_OFFSET)
  localparam logic [OFFSET_W-1:0] MAP_BASE = 16'h8000;
  localparam int unsigned ROUTER_MAP_LSB = 7;
  localparam int unsigned HIST_MAP_LSB = 8;

  // ERROR_STATUS bits
  localparam int unsigned ERR_DECODE = 0;
  localparam int unsigned ERR_UNIT = 1;
  localparam int unsigned ERR_TIMEOUT = 2;
  localparam int unsigned ERR_OVERRUN = 3;
  localparam int unsigned ERR_W = 4;

  typedef enum logic [1:0] {
    TARGET_LOCAL  = 2'd0,
    TARGET_UNIT   = 2'd1,
    TARGET_DECERR = 2'd2
  } target_kind_e;

  logic                          bus_valid;
  logic                          bus_write;
  logic         [REG_ADDR_W-1:0] bus_addr;
  logic         [REG_DATA_W-1:0] bus_wdata;
  logic         [     AGE_W-1:0] bus_age;
  logic                          bus_done;
  logic         [           1:0] bus_resp;
  logic         [REG_DATA_W-1:0] bus_rdata;

  gsb_block_e                    block;
  logic         [  OFFSET_W-1:0] offset;
  logic         [    PORT_W-1:0] port_index;
  target_kind_e                  target_kind;
  logic         [  TARGET_W-1:0] target;
  logic         [   TIMER_W-1:0] timer_q;
  logic                          timed_out;
  reg_rsp_t                      unit_rsp;

  logic                          local_write;
  logic                          local_error;
  logic         [REG_DATA_W-1:0] local_rdata;

  logic                          hold_shadow;
  logic                          commit_request;
  logic                          commit_overrun;
  logic                          map_write;
  logic                          map_register;
  logic                          router_map;
  logic                          hist_map;
  logic                          clear;
  logic                          queued;
  logic                          held_slot;
  logic                          held_scan;
  logic                          map_dirty;
  logic         [           1:0] barrier_count;
  logic         [     AGE_W-1:0] latency_last;
  logic         [     AGE_W-1:0] latency_max;
  logic         [REG_DATA_W-1:0] commit_count;

  logic         [     ERR_W-1:0] error_q;
  logic         [     ERR_W-1:0] error_events;
  logic         [REG_DATA_W-1:0] scratch_q;
  gsb_irq_src_t                  irq_events;
  logic         [     IRQ_W-1:0] irq_status;
  logic         [     IRQ_W-1:0] irq_enable;

  // --------------------------------------------------------------------------
  // AXI4-Lite slave
  // --------------------------------------------------------------------------

  gsb_axil_slave #(
      .AGE_W(AGE_W)
  ) u_axil_slave (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .hold_shadow   (hold_shadow),
      .bus_valid     (bus_valid),
      .bus_write     (bus_write),
      .bus_addr      (bus_addr),
      .bus_wdata     (bus_wdata),
      .bus_age       (bus_age),
      .bus_done      (bus_done),
      .bus_resp      (bus_resp),
      .bus_rdata     (bus_rdata)
  );

  // --------------------------------------------------------------------------
  // Block decode
  // --------------------------------------------------------------------------

  assign block      = gsb_block_e'(bus_addr[BLK_LSB+:BLK_W]);
  assign offset     = bus_addr[OFFSET_W-1:0];
  assign port_index = bus_addr[PORT_REG_LSB+:PORT_W];

  always_comb begin
    target_kind = TARGET_DECERR;
    target      = '0;
    unique case (block)
      BLK_CONTROL: target_kind = TARGET_LOCAL;
      BLK_TIME: begin
        target_kind = TARGET_UNIT;
        target      = TARGET_W'(REGP_TIME);
      end
      BLK_PORT: begin
        if (32'(port_index) < CFG.num_ports) begin
          target_kind = TARGET_UNIT;
          target      = TARGET_W'(REGP_PORT0) + TARGET_W'(port_index);
        end
      end
      BLK_CLASSIFY: begin
        target_kind = TARGET_UNIT;
        target      = TARGET_W'(REGP_CLASSIFY);
      end
      BLK_CORR: begin
        target_kind = TARGET_UNIT;
        target      = TARGET_W'(REGP_CORR);
      end
      BLK_ROUTER: begin
        target_kind = TARGET_UNIT;
        target      = TARGET_W'(REGP_ROUTER);
      end
      BLK_HIST, BLK_HIST_BINS, BLK_HIST_BIN2: begin
        target_kind = TARGET_UNIT;
        target      = TARGET_W'(REGP_HIST);
      end
      BLK_PROBE_GEN: begin
        target_kind = TARGET_UNIT;
        target      = TARGET_W'(REGP_PROBE_GEN);
      end
      BLK_PROBE_CHK: begin
        target_kind = TARGET_UNIT;
        target      = TARGET_W'(REGP_PROBE_CHK);
      end
      BLK_DMA: begin
        target_kind = TARGET_UNIT;
        target      = TARGET_W'(REGP_DMA);
      end
      default:     target_kind = TARGET_DECERR;
    endcase
  end

  // --------------------------------------------------------------------------
  // Register bus fan-out and timeout
  // --------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < REGP_COUNT; i++) begin
      reg_req[i]       = '0;
      reg_req[i].write = bus_write;
      reg_req[i].addr  = bus_addr;
      reg_req[i].wdata = bus_wdata;
      reg_req[i].valid = bus_valid && (target_kind == TARGET_UNIT) && (target == TARGET_W'(i));
    end
  end

  assign unit_rsp  = reg_rsp[target];
  assign timed_out = (timer_q == TIMER_W'(REG_TIMEOUT - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (bus_valid && !bus_done && target_kind == TARGET_UNIT) begin
      timer_q <= timer_q + 1'b1;
    end else begin
      timer_q <= '0;
    end
  end

  always_comb begin
    bus_done  = 1'b0;
    bus_resp  = RESP_OKAY;
    bus_rdata = '0;
    if (bus_valid) begin
      unique case (target_kind)
        TARGET_LOCAL: begin
          bus_done  = 1'b1;
          bus_resp  = local_error ? RESP_SLVERR : RESP_OKAY;
          bus_rdata = local_rdata;
        end
        TARGET_UNIT: begin
          if (unit_rsp.ready) begin
            bus_done  = 1'b1;
            bus_resp  = unit_rsp.error ? RESP_SLVERR : RESP_OKAY;
            bus_rdata = unit_rsp.rdata;
          end else if (timed_out) begin
            bus_done = 1'b1;
            bus_resp = RESP_SLVERR;
          end
        end
        default: begin
          bus_done = 1'b1;
          bus_resp = RESP_DECERR;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------

  always_comb begin
    local_error = 1'b0;
    local_rdata = '0;
    if (offset[SHADOW_BIT]) begin
      local_error = 1'b1;
    end else begin
      unique case (offset)
        REG_ID: begin
          local_rdata = ID_VALUE;
          local_error = bus_write;
        end
        REG_VERSION: begin
          local_rdata = VERSION_VALUE;
          local_error = bus_write;
        end
        REG_CONFIG0: begin
          local_rdata = {
            8'(CFG.table_banks), 8'(CFG.num_hists), 8'(CFG.num_groups), 8'(CFG.num_ports)
          };
          local_error = bus_write;
        end
        REG_CONFIG1: begin
          local_rdata = {16'(CFG.buckets_per_half), 16'(CFG.num_rules)};
          local_error = bus_write;
        end
        REG_COMMIT:       local_error = bus_write && bus_wdata[0] && queued;
        REG_COMMIT_STATUS: begin
          local_rdata = REG_DATA_W'({
            barrier_count, map_dirty, barrier_pending, held_scan, held_slot, queued
          });
          local_error = bus_write;
        end
        REG_GENERATION: begin
          local_rdata = REG_DATA_W'({live_floor, generation});
          local_error = bus_write;
        end
        REG_LATENCY: begin
          local_rdata = REG_DATA_W'(latency_last);
          local_error = bus_write;
        end
        REG_LATENCY_MAX: begin
          local_rdata = REG_DATA_W'(latency_max);
          local_error = bus_write;
        end
        REG_CONTROL:      local_rdata = '0;
        REG_COMMIT_COUNT: begin
          local_rdata = commit_count;
          local_error = bus_write;
        end
        REG_IRQ_STATUS:   local_rdata = REG_DATA_W'(irq_status);
        REG_IRQ_ENABLE:   local_rdata = REG_DATA_W'(irq_enable);
        REG_ERROR_STATUS: local_rdata = REG_DATA_W'(error_q);
        REG_SCRATCH:      local_rdata = scratch_q;
        default:          local_error = 1'b1;
      endcase
    end
  end

  assign local_write = bus_valid && bus_write && (target_kind == TARGET_LOCAL) && !local_error;

  assign commit_request = local_write && (offset == REG_COMMIT) && bus_wdata[0];
  assign commit_overrun = bus_valid && bus_write && (target_kind == TARGET_LOCAL) && !offset[SHADOW_BIT] &&
      (offset == REG_COMMIT) && bus_wdata[0] && queued;
  assign clear = local_write && (offset == REG_CONTROL) && bus_wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= '0;
    end else if (local_write && (offset == REG_SCRATCH)) begin
      scratch_q <= bus_wdata;
    end
  end

  // --------------------------------------------------------------------------
  // Map-dirty source
  // --------------------------------------------------------------------------

  // Thresholds and quantile fractions move no sample to another bank or bin,
  // so only the map pages set MAP_DIRTY. The unit's own SLVERR rejects an
  // index past the build's count.
  assign router_map = offset[OFFSET_W-1:ROUTER_MAP_LSB] == MAP_BASE[OFFSET_W-1:ROUTER_MAP_LSB];
  assign hist_map = offset[OFFSET_W-1:HIST_MAP_LSB] == MAP_BASE[OFFSET_W-1:HIST_MAP_LSB];
  assign map_register = ((block == BLK_ROUTER) && router_map) || ((block == BLK_HIST) && hist_map);

  assign map_write = bus_valid && bus_done && bus_write && map_register && (bus_resp == RESP_OKAY);

  // --------------------------------------------------------------------------
  // Error status
  // --------------------------------------------------------------------------

  always_comb begin
    error_events = '0;
    error_events[ERR_DECODE] = bus_valid && (target_kind == TARGET_DECERR);
    error_events[ERR_UNIT]    = bus_valid && (target_kind == TARGET_UNIT) && unit_rsp.ready && unit_rsp.error;
    error_events[ERR_TIMEOUT] = bus_valid && (target_kind == TARGET_UNIT) && !unit_rsp.ready && timed_out;
    error_events[ERR_OVERRUN] = commit_overrun;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (local_write && (offset == REG_ERROR_STATUS)) begin
      error_q <= (error_q & ~bus_wdata[ERR_W-1:0]) | error_events;
    end else begin
      error_q <= error_q | error_events;
    end
  end

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------

  gsb_commit #(
      .AGE_W(AGE_W)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .request        (commit_request),
      .request_age    (bus_age),
      .map_write      (map_write),
      .clear          (clear),
      .slot_busy      (slot_busy),
      .scan_busy      (scan_busy),
      .barrier_done   (barrier_done),
      .commit         (commit),
      .generation     (generation),
      .live_floor     (live_floor),
      .barrier_pending(barrier_pending),
      .hold_shadow    (hold_shadow),
      .queued         (queued),
      .held_slot      (held_slot),
      .held_scan      (held_scan),
      .map_dirty      (map_dirty),
      .map_queued     (map_queued),
      .barrier_count  (barrier_count),
      .latency_last   (latency_last),
      .latency_max    (latency_max),
      .commit_count   (commit_count)
  );

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------

  always_comb begin
    irq_events             = irq_src;
    irq_events.commit_done = irq_src.commit_done || barrier_done;
    irq_events.error       = irq_src.error || (error_events != '0);
  end

  gsb_irq u_irq (
      .clk              (clk),
      .rst_n            (rst_n),
      .events           (irq_events),
      .status_clear     (local_write && (offset == REG_IRQ_STATUS)),
      .status_clear_mask(bus_wdata[IRQ_W-1:0]),
      .enable_write     (local_write && (offset == REG_IRQ_ENABLE)),
      .enable_wdata     (bus_wdata[IRQ_W-1:0]),
      .status           (irq_status),
      .enable           (irq_enable),
      .irq              (irq)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [REGP_COUNT-1:0] request_valids;

  always_comb begin
    for (int i = 0; i < REGP_COUNT; i++) begin
      request_valids[i] = reg_req[i].valid;
    end
  end

  a_one_unit_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(request_valids));

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_valid && !bus_done |=> bus_valid && $stable(
      bus_addr
  ) && $stable(
      request_valids
  ));

  a_unit_answers_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) timer_q < TIMER_W'(REG_TIMEOUT));

  a_no_shadow_write_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_valid && bus_write && bus_addr[SHADOW_BIT] |-> !barrier_pending);
`endif

  // --------------------------------------------------------------------------
  // Commit bookkeeping from the register bus
  // --------------------------------------------------------------------------

`ifdef FORMAL
  `define GSB_CONTROL_CHECK
`endif
`ifndef SYNTHESIS
  `define GSB_CONTROL_CHECK
`endif

`ifdef GSB_CONTROL_CHECK
  // The address is decoded here again, apart from the register file
  logic             check_commit_reg;
  logic             check_map_reg;
  logic             check_answer;
  logic             check_commit_answer;
  logic             check_commit_okay;
  logic             check_map_okay;
  logic             check_shadow_write;
  logic             check_commit_waiting;
  logic [      1:0] check_owed_q;
  logic [      2:0] check_barriers_q;
  logic [GEN_W-1:0] check_pulses_q;
  logic             check_dirty_q;

  assign check_commit_reg = (bus_addr[BLK_LSB+:BLK_W] == BLK_W'(BLK_CONTROL)) &&
      (bus_addr[BLK_LSB-1:2] == REG_COMMIT[BLK_LSB-1:2]);
  // Router MAP at 0x8000 to 0x807F, histogram MAP_CONFIG and MAP_OFFSET at
  // 0x8000 to 0x80FF
  assign check_map_reg = ((bus_addr[BLK_LSB+:BLK_W] == BLK_W'(BLK_ROUTER)) &&
      (bus_addr[BLK_LSB-1:0] >= 16'h8000) && (bus_addr[BLK_LSB-1:0] <= 16'h807F)) ||
      ((bus_addr[BLK_LSB+:BLK_W] == BLK_W'(BLK_HIST)) &&
      (bus_addr[BLK_LSB-1:0] >= 16'h8000) && (bus_addr[BLK_LSB-1:0] <= 16'h80FF));
  assign check_answer = bus_valid && bus_done && bus_write;
  assign check_commit_answer = check_answer && check_commit_reg && bus_wdata[0];
  assign check_commit_okay = check_commit_answer && (bus_resp == RESP_OKAY);
  assign check_map_okay = check_answer && check_map_reg && (bus_resp == RESP_OKAY);
  assign check_shadow_write = bus_valid && bus_write && bus_addr[SHADOW_BIT];
  assign check_commit_waiting = (check_owed_q != 2'd0) && !commit.valid;

  // Commits owed to OKAY COMMIT writes, accepted commits without their
  // barrier, pulses, and a map write since the last commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_owed_q     <= '0;
      check_barriers_q <= '0;
      check_pulses_q   <= '0;
      check_dirty_q    <= 1'b0;
    end else begin
      check_owed_q     <= check_owed_q + 2'(check_commit_okay) - 2'(commit.valid);
      check_barriers_q <= check_barriers_q + 3'(commit.valid) - 3'(barrier_done);
      check_pulses_q   <= check_pulses_q + GEN_W'(commit.valid);
      check_dirty_q    <= check_map_okay || (check_dirty_q && !commit.valid);
    end
  end

`ifdef FORMAL
  a_shadow_held_formal :
  assert property (@(posedge clk) !rst_n || !check_shadow_write ||
                   ((check_owed_q == 2'd0) && (check_barriers_q == 3'd0)));

  a_commit_owed_formal :
  assert property (@(posedge clk) !rst_n || check_owed_q == 2'(queued) + 2'(commit.valid));

  a_commit_overrun_formal :
  assert property (@(posedge clk) !rst_n || !check_commit_answer ||
                   (bus_resp == (check_commit_waiting ? RESP_SLVERR : RESP_OKAY)));

  a_generation_counted_formal :
  assert property (@(posedge clk) !rst_n || generation == check_pulses_q + GEN_W'(commit.valid));

  a_map_swap_formal :
  assert property (@(posedge clk) !rst_n || !commit.valid || commit.map_swap == check_dirty_q);

  a_barriers_counted_formal :
  assert property (@(posedge clk) !rst_n || 3'(barrier_count) == check_barriers_q + 3'(commit.valid));

  a_map_dirty_counted_formal :
  assert property (@(posedge clk) !rst_n || commit.valid || map_dirty == check_dirty_q);
`else
  a_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_shadow_write |-> (check_owed_q == 2'd0) && (check_barriers_q == 3'd0));

  a_commit_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_owed_q == 2'(queued) + 2'(commit.valid));

  a_commit_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_commit_answer |-> bus_resp == (check_commit_waiting ? RESP_SLVERR : RESP_OKAY));

  a_generation_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      generation == check_pulses_q + GEN_W'(commit.valid));

  a_map_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit.valid |-> commit.map_swap == check_dirty_q);

  a_barriers_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      3'(barrier_count) == check_barriers_q + 3'(commit.valid));

  a_map_dirty_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !commit.valid |-> map_dirty == check_dirty_q);

  a_barrier_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_done |-> check_barriers_q != 3'd0);
`endif
`endif
  `undef GSB_CONTROL_CHECK

endmodule
