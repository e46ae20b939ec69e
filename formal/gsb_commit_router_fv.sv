// ============================================================================
// gsb_commit_router_fv.sv : formal harness, router maps by generation
// ============================================================================

module gsb_commit_router_fv
  import gsb_pkg::*;
  import gsb_router_pkg::*;
(
    input logic                        clk,
    input gsb_reg_req_t                reg_req,
    input logic                        commit_valid,
    input logic                        commit_map_swap,
    input logic                        map_queued,
    input logic         [   GEN_W-1:0] live_floor,
    input logic                        csmp_valid,
    input gsb_sample_t                 csmp,
    input logic                        psmp_valid,
    input gsb_sample_t                 psmp,
    input logic                        scan_busy,
    input logic         [SOURCE_W-1:0] watch_source,
    input logic         [   GEN_W-1:0] watch_gen
);

  localparam gsb_cfg_t CFG = '{
      num_ports: GSB_CFG_SMALL.num_ports,
      num_rules: GSB_CFG_SMALL.num_rules,
      num_profiles: GSB_CFG_SMALL.num_profiles,
      num_groups: GSB_CFG_SMALL.num_groups,
      table_banks: GSB_CFG_SMALL.table_banks,
      buckets_per_half: GSB_CFG_SMALL.buckets_per_half,
      ways: GSB_CFG_SMALL.ways,
      stash_depth: GSB_CFG_SMALL.stash_depth,
      ring_depth: GSB_CFG_SMALL.ring_depth,
      num_hists: GSB_CFG_SMALL.num_hists,
      num_bins: GSB_CFG_SMALL.num_bins,
      rec_fifo_depth: GSB_CFG_SMALL.rec_fifo_depth,
      rec_cdc_depth: GSB_CFG_SMALL.rec_cdc_depth,
      tc_fifo_depth: GSB_CFG_SMALL.tc_fifo_depth,
      ptx_fifo_depth: GSB_CFG_SMALL.ptx_fifo_depth,
      bank_queue_depth: GSB_CFG_SMALL.bank_queue_depth,
      sample_fifo_depth: 2,
      probe_lanes: 1,
      dma_rings: GSB_CFG_SMALL.dma_rings,
      dma_outstanding: GSB_CFG_SMALL.dma_outstanding,
      dma_stage_records: GSB_CFG_SMALL.dma_stage_records,
      probe_streams: 1,
      probe_pend_depth: GSB_CFG_SMALL.probe_pend_depth,
      probe_sample_depth: GSB_CFG_SMALL.probe_sample_depth
  };
  localparam int unsigned NUM_SOURCES = PROBE_SOURCE0 + CFG.probe_streams;
  localparam logic [REG_ADDR_W-1:0] ROUTER_BASE = REG_ADDR_W'(BLK_ROUTER) << BLK_LSB;

  // The solver starts in reset for three cycles, then runs free
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_n = reset_count_q == 2'd3;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  gsb_reg_rsp_t                  reg_rsp;
  gsb_commit_t                   commit;
  logic          [    GEN_W-1:0] generation_q;
  logic                          csmp_ready;
  logic                          psmp_ready;
  logic                          hist_valid;
  gsb_hist_req_t                 hist_req;
  logic                          dma_valid;
  gsb_dma_req_t                  dma_req;
  logic          [NUM_SLOTS-1:0] busy_slot;

  assign commit.valid    = commit_valid;
  assign commit.gen      = generation_q + 1'b1;
  assign commit.map_swap = commit_map_swap;

  gsb_sample_router #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_router (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req   (reg_req),
      .reg_rsp   (reg_rsp),
      .commit    (commit),
      .generation(generation_q),
      .live_floor(live_floor),
      .map_queued(map_queued),
      .csmp_valid(csmp_valid),
      .csmp      (csmp),
      .csmp_ready(csmp_ready),
      .psmp_valid(psmp_valid),
      .psmp      (psmp),
      .psmp_ready(psmp_ready),
      .scan_busy (scan_busy),
      .hist_valid(hist_valid),
      .hist_req  (hist_req),
      .dma_valid (dma_valid),
      .dma_req   (dma_req),
      .busy_slot (busy_slot)
  );

  // --------------------------------------------------------------------------
  // Environment: generations, commits, register bus and samples
  // --------------------------------------------------------------------------

  logic         [   GEN_W-1:0] commits_q;
  gsb_reg_req_t                reg_req_q;
  logic                        reg_ready_q;
  logic                        csmp_wait_q;
  logic                        psmp_wait_q;
  gsb_sample_t                 csmp_q;
  gsb_sample_t                 psmp_q;
  logic         [SOURCE_W-1:0] watch_source_q;
  logic         [   GEN_W-1:0] watch_gen_q;
  logic                        started_q = 1'b0;
  logic                        map_queued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      generation_q <= '0;
      commits_q    <= '0;
      reg_req_q    <= '0;
      reg_ready_q  <= 1'b0;
      csmp_wait_q  <= 1'b0;
      psmp_wait_q  <= 1'b0;
      map_queued_q <= 1'b0;
    end else begin
      map_queued_q <= map_queued;
      if (commit_valid) begin
        generation_q <= generation_q + 1'b1;
        if (commits_q != '1) commits_q <= commits_q + 1'b1;
      end
      reg_req_q   <= reg_req;
      reg_ready_q <= reg_rsp.ready;
      csmp_wait_q <= csmp_valid && !csmp_ready;
      psmp_wait_q <= psmp_valid && !psmp_ready;
    end
    csmp_q         <= csmp;
    psmp_q         <= psmp;
    watch_source_q <= watch_source;
    watch_gen_q    <= watch_gen;
    started_q      <= 1'b1;
  end

  // A sample carries a generation that has been committed and not yet retired
  function automatic logic live_gen(logic [GEN_W-1:0] gen);
    logic [GEN_W-1:0] age;
    age = generation_q - gen;
    return (age < GEN_W'(NUM_SLOTS)) && (age <= commits_q);
  endfunction

  logic commit_slot_free;
  assign commit_slot_free = !busy_slot[gen_slot(
      commit.gen
  )] && !(csmp_valid && gen_slot(
      csmp.gen
  ) == gen_slot(
      commit.gen
  )) && !(psmp_valid && gen_slot(
      psmp.gen
  ) == gen_slot(
      commit.gen
  ));

  always_comb begin
    if (!rst_n) begin
      assume (!reg_req.valid);
      assume (!commit_valid);
      assume (!map_queued);
      assume (!csmp_valid && !psmp_valid);
    end else begin
      // Commit only into a free slot, never while a register write is in flight
      assume (!commit_valid || (commit_slot_free && !(reg_req.valid && reg_req.write)));

      // Queued map commit as the commit unit drives it: no pulse while it is
      // set, and it ends only in a map-swap pulse
      assume (!map_queued || !commit_valid);
      assume (!map_queued_q || map_queued || (commit_valid && commit_map_swap));

      // Register requests held until the one-cycle response, then dropped
      assume (!(reg_req_q.valid && !reg_ready_q) || (reg_req == reg_req_q));
      assume (!reg_req.valid || (reg_req.addr[BLK_LSB+:BLK_W] == BLK_W'(BLK_ROUTER) && reg_req.addr[1:0] == 2'b00));
      assume (!reg_ready_q || !reg_req.valid);

      // Samples stable until taken, of live generations, of the watched source
      assume (!csmp_wait_q || (csmp_valid && csmp == csmp_q));
      assume (!psmp_wait_q || (psmp_valid && psmp == psmp_q));
      assume (!csmp_valid || (live_gen(csmp.gen) && csmp.source == watch_source));
      assume (!psmp_valid || (live_gen(psmp.gen) && psmp.source == watch_source));
      // Fields the router only carries are held at zero to keep the proof small
      assume (csmp.end_ts == '0 && csmp.seq == '0 && csmp.start_tag == '0 && csmp.end_tag == '0);
      assume (psmp.end_ts == '0 && psmp.seq == '0 && psmp.start_tag == '0 && psmp.end_tag == '0);
    end
    assume (32'(watch_source) < NUM_SOURCES);
    // The watched source and generation are fixed for the whole trace
    assume (!started_q || (watch_source == watch_source_q && watch_gen == watch_gen_q));
  end

  // --------------------------------------------------------------------------
  // Ghost: the watched source's settings committed for the watched generation
  // --------------------------------------------------------------------------

  gsb_route_map_t ghost_shadow_q;
  gsb_threshold_t ghost_threshold_shadow_q[CFG.dma_rings];
  gsb_route_map_t ghost_map_q;
  gsb_threshold_t ghost_threshold_q       [CFG.dma_rings];
  logic           ghost_valid_q;
  logic           write_done;

  assign write_done = reg_req.valid && reg_req.write && reg_rsp.ready && !reg_rsp.error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost_shadow_q <= '0;
      ghost_map_q    <= '0;
      ghost_valid_q  <= (watch_gen == '0);
      for (int r = 0; r < CFG.dma_rings; r++) begin
        ghost_threshold_shadow_q[r] <= '0;
        ghost_threshold_q[r]        <= '0;
      end
    end else begin
      if (write_done && reg_req.addr == ROUTER_BASE + REG_ADDR_W'(ROUTER_MAP_BASE) + REG_ADDR_W'(4 * watch_source)) begin
        ghost_shadow_q.hist        <= reg_req.wdata[MAP_HIST_LSB+:HIST_W];
        ghost_shadow_q.hist_enable <= reg_req.wdata[MAP_HIST_EN_BIT];
        ghost_shadow_q.ring        <= reg_req.wdata[MAP_RING_LSB+:RING_W];
        ghost_shadow_q.ring_enable <= reg_req.wdata[MAP_RING_EN_BIT];
      end
      for (int r = 0; r < CFG.dma_rings; r++) begin
        if (write_done && reg_req.addr == ROUTER_BASE + REG_ADDR_W'(ROUTER_THRESHOLD_BASE) + REG_ADDR_W'(4 * r)) begin
          ghost_threshold_shadow_q[r] <= gsb_threshold_t'(reg_req.wdata);
        end
      end
      if (commit_valid && commit.gen == watch_gen) begin
        ghost_map_q       <= ghost_shadow_q;
        ghost_threshold_q <= ghost_threshold_shadow_q;
        ghost_valid_q     <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic hist_of_watch;
  logic dma_of_watch;

  assign hist_of_watch = hist_valid && hist_req.kind == HIST_SAMPLE && hist_req.gen == watch_gen;
  assign dma_of_watch  = dma_valid && dma_req.sample.gen == watch_gen;

  // A sample is binned with its own generation's map
  a_hist_own_map :
  assert property (@(posedge clk) !rst_n || !hist_of_watch ||
      (ghost_valid_q && ghost_map_q.hist_enable && hist_req.hist == ghost_map_q.hist));

  // A record goes to its own generation's ring, with that generation's threshold
  a_dma_own_map :
  assert property (@(posedge clk) !rst_n || !dma_of_watch ||
      (ghost_valid_q && ghost_map_q.ring_enable && dma_req.ring == ghost_map_q.ring &&
       dma_req.sample.latency >= ghost_threshold_q[ghost_map_q.ring]));

  // Reachability of the checked cases
  c_hist_watch :
  cover property (@(posedge clk) rst_n && hist_of_watch && commits_q >= 8'd2);

  c_dma_watch :
  cover property (@(posedge clk) rst_n && dma_of_watch && commits_q >= 8'd1);

endmodule
