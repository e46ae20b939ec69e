// ============================================================================
// gsb_router_pkg.sv : sample router map fields and register offsets
// ============================================================================

package gsb_router_pkg;

  import gsb_pkg::*;

  typedef struct packed {
    logic              hist_enable;
    logic [HIST_W-1:0] hist;
    logic              ring_enable;
    logic [RING_W-1:0] ring;
  } gsb_route_map_t;

  typedef logic signed [LATENCY_W-1:0] gsb_threshold_t;

  // MAP register fields
  localparam int unsigned MAP_HIST_LSB = 0;
  localparam int unsigned MAP_HIST_EN_BIT = 8;
  localparam int unsigned MAP_RING_LSB = 16;
  localparam int unsigned MAP_RING_EN_BIT = 24;

  // Register offsets
  localparam int unsigned ROUTER_OFFSET_W = 16;

  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_CONTROL = 16'h0000;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_STATUS = 16'h0004;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_INTERVAL_PERIOD = 16'h0008;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_SAMPLES = 16'h0010;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_HIST_SAMPLES = 16'h0014;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_DMA_SAMPLES = 16'h0018;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_BELOW_THRESHOLD = 16'h001C;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_UNMAPPED = 16'h0020;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_SWAPS = 16'h0024;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_SWAP_CONFLICTS = 16'h0028;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_ACTIVE_BASE = 16'h1000;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_MAP_BASE = 16'h8000;
  localparam logic [ROUTER_OFFSET_W-1:0] ROUTER_THRESHOLD_BASE = 16'h8080;

  localparam int unsigned ROUTER_SLOT_STRIDE_LSB = 8;  // 0x100 per active slot
  localparam int unsigned ROUTER_THRESHOLD_SEL = 7;  // 0x80 within a slot or shadow

  // Counter events
  typedef enum int unsigned {
    COUNT_SAMPLES         = 0,
    COUNT_HIST_SAMPLES    = 1,
    COUNT_DMA_SAMPLES     = 2,
    COUNT_BELOW_THRESHOLD = 3,
    COUNT_UNMAPPED        = 4,
    COUNT_SWAPS           = 5,
    COUNT_SWAP_CONFLICTS  = 6,
    COUNT_NUM             = 7
  } gsb_router_count_e;

endpackage
