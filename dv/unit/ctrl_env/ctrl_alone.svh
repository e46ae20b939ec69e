// ============================================================================
// ctrl_alone.svh : control unit with every other unit stubbed
// ============================================================================

  logic [NUM_SLOTS-1:0] slot_busy = '0;
  logic scan_busy = 1'b0;

  `include "ctrl_bench.svh"
  `include "ctrl_axil.svh"

  localparam logic [REGP_COUNT-1:0] STUB_SKIP = '0;

  `include "ctrl_stubs.svh"
