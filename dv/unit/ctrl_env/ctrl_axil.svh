// ============================================================================
// ctrl_axil.svh : control unit instance and AXI4-Lite driver
// ============================================================================

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // Unit stub answer delays: cycles, or one of these modes
  localparam int STUB_RANDOM = -1;
  localparam int STUB_AT_ONCE = -2;

  localparam logic [19:0] REG_COMMIT = 20'h00010;
  localparam logic [19:0] REG_COMMIT_STATUS = 20'h00014;
  localparam logic [19:0] REG_GENERATION = 20'h00018;
  localparam logic [19:0] REG_LATENCY = 20'h0001C;
  localparam logic [19:0] REG_LATENCY_MAX = 20'h00020;
  localparam logic [19:0] REG_CONTROL = 20'h00024;
  localparam logic [19:0] REG_COMMIT_COUNT = 20'h00028;
  localparam logic [19:0] REG_ERROR_STATUS = 20'h00034;
  localparam logic [19:0] REG_SCRATCH = 20'h00038;

  // --------------------------------------------------------------------------
  // Control unit
  // --------------------------------------------------------------------------

  logic                           awvalid = 1'b0;
  logic                           awready;
  logic         [AXIL_ADDR_W-1:0] awaddr = '0;
  logic                           wvalid = 1'b0;
  logic                           wready;
  logic         [ REG_DATA_W-1:0] wdata = '0;
  logic                           bvalid;
  logic                           bready = 1'b1;
  logic         [            1:0] bresp;
  logic                           arvalid = 1'b0;
  logic                           arready;
  logic         [AXIL_ADDR_W-1:0] araddr = '0;
  logic                           rvalid;
  logic                           rready = 1'b1;
  logic         [ REG_DATA_W-1:0] rdata;
  logic         [            1:0] rresp;

  gsb_reg_req_t                   reg_req             [REGP_COUNT];
  gsb_reg_rsp_t                   reg_rsp             [REGP_COUNT];
  gsb_commit_t                    commit;
  logic         [      GEN_W-1:0] generation;
  logic                           barrier_done = 1'b0;
  logic                           barrier_pending;
  logic         [      GEN_W-1:0] live_floor;
  logic                           map_queued;
  gsb_irq_src_t                   irq_src = '0;
  logic                           irq;

  gsb_control #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_awaddr  (awaddr),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (4'hF),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (bready),
      .s_axil_bresp   (bresp),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_araddr  (araddr),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (rready),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit         (commit),
      .generation     (generation),
      .barrier_done   (barrier_done),
      .barrier_pending(barrier_pending),
      .slot_busy      (slot_busy),
      .scan_busy      (scan_busy),
      .live_floor     (live_floor),
      .map_queued     (map_queued),
      .irq_src        (irq_src),
      .irq            (irq)
  );

  // --------------------------------------------------------------------------
  // AXI4-Lite driver
  // --------------------------------------------------------------------------

  semaphore write_lock = new(1);
  semaphore read_lock = new(1);

  // Cycles of the last write handshake and response
  int       write_handshake_cycle = 0;
  int       write_response_cycle = 0;

  // A COMMIT write from its handshake until the model sees it accepted
  bit       commit_queued = 0;
  int       commit_handshake = 0;

  // Cleared by a test that must see an access end in the response cycle
  bit       axi_idle_after = 1;

  // Cycles by which write data leads its address, negative when it lags
  int       axi_data_lead = 0;

  task automatic axi_write(input logic [19:0] address, input logic [31:0] data,
                           output logic [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    int lag;
    write_lock.get();
    lag = (axi_data_lead < 0) ? -axi_data_lead : axi_data_lead;
    @(negedge clk);
    awvalid = (axi_data_lead <= 0);
    awaddr  = address;
    wvalid  = (axi_data_lead >= 0);
    wdata   = data;
    while (!(aw_done && w_done)) begin
      bit aw_fire;
      bit w_fire;
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      if ((aw_fire || aw_done) && (w_fire || w_done)) begin
        write_handshake_cycle = cycle;
        if (address == REG_COMMIT) begin
          commit_queued    = 1;
          commit_handshake = cycle;
        end
      end
      @(negedge clk);
      if (aw_fire) begin
        awvalid = 1'b0;
        aw_done = 1;
      end
      if (w_fire) begin
        wvalid = 1'b0;
        w_done = 1;
      end
      if (lag > 0) begin
        lag--;
        if (lag == 0 && axi_data_lead > 0) awvalid = 1'b1;
        if (lag == 0 && axi_data_lead < 0) wvalid = 1'b1;
      end
    end
    while (!(bvalid && bready)) @(negedge clk);
    resp = bresp;
    write_response_cycle = cycle;
    if (axi_idle_after) @(negedge clk);
    write_lock.put();
  endtask

  task automatic axi_read(input logic [19:0] address, output logic [31:0] data,
                          output logic [1:0] resp);
    read_lock.get();
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = address;
    while (!(arvalid && arready)) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!(rvalid && rready)) @(negedge clk);
    data = rdata;
    resp = rresp;
    if (axi_idle_after) @(negedge clk);
    read_lock.put();
  endtask

  task automatic read_reg(logic [19:0] address, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(address, data, resp);
    check(resp == OKAY, $sformatf("read %05h failed", address));
  endtask

  task automatic write_ok(logic [19:0] address, logic [31:0] data);
    logic [1:0] resp;
    axi_write(address, data, resp);
    check(resp == OKAY, $sformatf("write %05h failed", address));
  endtask
