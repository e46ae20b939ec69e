// ============================================================================
// gsb_dma.sv : record DMA to four host rings
// ============================================================================

module gsb_dma
  import gsb_pkg::*;
  import gsb_dma_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    input gsb_time_t wall_offset[2**EPOCH_W],

    input logic         dma_valid,
    input gsb_dma_req_t dma_req,

    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,

    output gsb_irq_src_t irq_src
);

  localparam int unsigned NUM_RINGS = CFG.dma_rings;
  localparam int unsigned STAGE_RECORDS = CFG.dma_stage_records;
  localparam int unsigned MAX_BURSTS = CFG.dma_outstanding;
  localparam int unsigned STAGE_W = $clog2(STAGE_RECORDS);
  localparam int unsigned RING_SEL_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;
  localparam int unsigned OUTSTAND_W = $clog2(MAX_BURSTS + 1);

  gsb_dma_ring_cfg_t                             ring_cfg          [NUM_RINGS];
  gsb_dma_ring_status_t                          ring_status       [NUM_RINGS];
  logic                 [         NUM_RINGS-1:0] ring_busy;
  logic                 [        AXI_ADDR_W-1:0] ring_base         [NUM_RINGS];
  logic                 [       LOG2_SIZE_W-1:0] ring_log2_size    [NUM_RINGS];

  logic                                          record_valid;
  logic                 [            RING_W-1:0] record_ring;
  logic                 [          RECORD_W-1:0] record;
  logic                 [         NUM_RINGS-1:0] ring_record_valid;
  logic                 [         NUM_RINGS-1:0] ring_accept;
  logic                 [        RING_SEL_W-1:0] ring_sel;

  logic                 [         NUM_RINGS-1:0] burst_request;
  logic                 [   BURST_RECORDS_W-1:0] burst_records     [NUM_RINGS];
  logic                 [           INDEX_W-1:0] burst_first       [NUM_RINGS];
  logic                 [         NUM_RINGS-1:0] burst_grant;
  logic                 [         NUM_RINGS-1:0] record_freed;
  logic                 [         NUM_RINGS-1:0] response_valid;
  logic                                          response_error;
  logic                 [        OUTSTAND_W-1:0] outstanding;

  logic                                          stage_wen;
  logic                 [RING_SEL_W+STAGE_W-1:0] stage_waddr;
  logic                 [          RECORD_W-1:0] stage_wdata;
  logic                                          irq_dma_ring;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  gsb_dma_regs #(
      .reg_req_t (reg_req_t),
      .reg_rsp_t (reg_rsp_t),
      .NUM_RINGS (NUM_RINGS),
      .OUTSTAND_W(OUTSTAND_W)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_req     (reg_req),
      .reg_rsp     (reg_rsp),
      .ring_cfg    (ring_cfg),
      .ring_status (ring_status),
      .outstanding (outstanding),
      .irq_dma_ring(irq_dma_ring)
  );

  always_comb begin
    irq_src          = '0;
    irq_src.dma_ring = irq_dma_ring;
  end

  // --------------------------------------------------------------------------
  // Record fields
  // --------------------------------------------------------------------------

  gsb_dma_format u_format (
      .clk         (clk),
      .rst_n       (rst_n),
      .wall_offset (wall_offset),
      .dma_valid   (dma_valid),
      .dma_req     (dma_req),
      .record_valid(record_valid),
      .record_ring (record_ring),
      .record      (record)
  );

  // --------------------------------------------------------------------------
  // Rings
  // --------------------------------------------------------------------------

  assign ring_sel = RING_SEL_W'(record_ring);

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    assign ring_record_valid[r] = record_valid && (ring_sel == RING_SEL_W'(r));
    assign ring_busy[r]         = ring_status[r].busy;
    assign ring_base[r]         = ring_cfg[r].base;
    assign ring_log2_size[r]    = ring_cfg[r].log2_size;

    gsb_dma_ring #(
        .STAGE_RECORDS(STAGE_RECORDS),
        .MAX_BURSTS   (MAX_BURSTS)
    ) u_ring (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg           (ring_cfg[r]),
        .record_valid  (ring_record_valid[r]),
        .accept        (ring_accept[r]),
        .burst_request (burst_request[r]),
        .burst_records (burst_records[r]),
        .burst_first   (burst_first[r]),
        .burst_grant   (burst_grant[r]),
        .record_freed  (record_freed[r]),
        .response_valid(response_valid[r]),
        .response_error(response_error),
        .status        (ring_status[r])
    );
  end

  // --------------------------------------------------------------------------
  // Staging write
  // --------------------------------------------------------------------------

  assign stage_wen   = |ring_accept;
  assign stage_waddr = {ring_sel, ring_status[ring_sel].record_number[STAGE_W-1:0]};

  always_comb begin
    stage_wdata = record;
    stage_wdata[RECORD_W-1-:RECORD_NUMBER_W] = ring_status[ring_sel].record_number;
  end

  // --------------------------------------------------------------------------
  // AXI4 write master
  // --------------------------------------------------------------------------

  gsb_dma_write #(
      .NUM_RINGS    (NUM_RINGS),
      .STAGE_RECORDS(STAGE_RECORDS),
      .MAX_BURSTS   (MAX_BURSTS)
  ) u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .burst_request (burst_request),
      .burst_records (burst_records),
      .burst_first   (burst_first),
      .ring_base     (ring_base),
      .ring_log2_size(ring_log2_size),
      .burst_grant   (burst_grant),
      .record_freed  (record_freed),
      .stage_wen     (stage_wen),
      .stage_waddr   (stage_waddr),
      .stage_wdata   (stage_wdata),
      .ring_busy     (ring_busy),
      .response_valid(response_valid),
      .response_error(response_error),
      .outstanding   (outstanding),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ring_accept));

  a_ring_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> int'(record_ring) < NUM_RINGS);

  initial begin
    assert (STAGE_RECORDS >= BURST_RECORDS && (STAGE_RECORDS & (STAGE_RECORDS - 1)) == 0)
    else $fatal(1, "gsb_dma: staging must be a power of two of at least one burst");
    assert (NUM_RINGS <= 2 ** AXI_ID_W)
    else $fatal(1, "gsb_dma: one AXI ID per ring");
  end
`endif

endmodule
