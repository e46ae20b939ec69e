// ============================================================================
// router_alone.svh : sample router driven directly on its ports
// ============================================================================

  gsb_commit_t             commit = '0;
  logic        [GEN_W-1:0] generation = '0;
  logic        [GEN_W-1:0] live_floor = '0;
  logic                    map_queued = 1'b0;
  logic                    scan_busy = 1'b0;

  `include "ctrl_bench.svh"
  `include "router_dut.svh"

  initial router_req = '0;

  localparam logic [19:0] ROUTER_BASE = 20'h50000;
  localparam logic [15:0] R_CONTROL = 16'h0000;
  localparam logic [15:0] R_MAP = 16'h8000;
  localparam logic [15:0] R_THRESHOLD = 16'h8080;

  // --------------------------------------------------------------------------
  // Register bus driver
  // --------------------------------------------------------------------------

  task automatic reg_access(input bit write, input logic [15:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    router_req.valid = 1'b1;
    router_req.write = write;
    router_req.addr  = ROUTER_BASE | 20'(offset);
    router_req.wdata = data;
    while (!router_rsp.ready) @(negedge clk);
    rdata      = router_rsp.rdata;
    error      = router_rsp.error;
    router_req = '0;
  endtask

  task automatic reg_write(logic [15:0] offset, logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    reg_access(1'b1, offset, data, rdata, error);
    check(!error, $sformatf("write %04h refused", offset));
  endtask

  task automatic reg_read(logic [15:0] offset, output logic [31:0] data);
    bit error;
    reg_access(1'b0, offset, '0, data, error);
    check(!error, $sformatf("read %04h refused", offset));
  endtask

  // Transfers taken at the last edge
  logic ready_transfer[2] = '{1'b0, 1'b0};

  always @(posedge clk) begin
    ready_transfer[0] <= csmp_valid && csmp_ready;
    ready_transfer[1] <= psmp_valid && psmp_ready;
  end

  task automatic drive_input(int index, logic valid, gsb_sample_t sample);
    if (index == 0) begin
      csmp_valid <= valid;
      csmp       <= sample;
    end else begin
      psmp_valid <= valid;
      psmp       <= sample;
    end
  endtask

  // Source of each sample, recorded when it is driven
  int sample_source[int];

  always @(negedge clk) begin
    if (csmp_valid) sample_source[int'(csmp.seq)] = csmp.source;
    if (psmp_valid) sample_source[int'(psmp.seq)] = psmp.source;
  end
