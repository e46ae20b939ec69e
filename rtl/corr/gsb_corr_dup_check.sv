// ============================================================================
// gsb_corr_dup_check.sv : no duplicate VALID entry after a write-back
// ============================================================================

// After every write-back the bucket pair it wrote and the stash must hold no
// two VALID live entries of one key, group and generation. Entries of one
// generation are always eligible for each other, so such a pair would be
// mutual duplicates.
module gsb_corr_dup_check
  import gsb_pkg::*;
  import gsb_corr_pkg::*;
#(
    parameter  gsb_cfg_t    CFG      = GSB_CFG_FULL,
    localparam int unsigned LBW      = $clog2(CFG.buckets_per_half),
    localparam int unsigned WAYS     = CFG.ways,
    localparam int unsigned NW       = 2 * WAYS,
    localparam int unsigned NS       = CFG.stash_depth,
    localparam int unsigned NSLOT    = NW + NS,
    localparam int unsigned ROW_BITS = WAYS * ENTRY_W
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic              [DEADLINE_W-1:0] now64,
    input logic                               wb_valid,
    input logic              [  ROW_BITS-1:0] wb_rows      [ 2],
    input logic              [       LBW-1:0] wb_left,
    input logic              [       LBW-1:0] wb_right,
    input corr_stash_entry_t                  stash_entries[NS]
);

  typedef struct packed {
    logic                valid;
    logic [KEY_HI_W-1:0] key_hi;
    logic [LBW-1:0]      left;
    logic [LBW-1:0]      right;
    logic [GROUP_W-1:0]  group;
    logic [GEN_W-1:0]    gen;
  } check_slot_t;

  logic                       check_valid_q;
  logic        [ROW_BITS-1:0] check_rows_q    [    2];
  logic        [     LBW-1:0] check_left_q;
  logic        [     LBW-1:0] check_right_q;
  check_slot_t                check_slot      [NSLOT];
  logic                       duplicate_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_valid_q <= 1'b0;
    else check_valid_q <= wb_valid;
  end

  always_ff @(posedge clk) begin
    check_rows_q[0] <= wb_rows[0];
    check_rows_q[1] <= wb_rows[1];
    check_left_q    <= wb_left;
    check_right_q   <= wb_right;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int i = 0; i < NSLOT; i++) begin
      if (i < NW) begin
        gsb_entry_t way;
        way = gsb_entry_t'(check_rows_q[i/WAYS][(i%WAYS)*ENTRY_W+:ENTRY_W]);
        check_slot[i].valid  = (way.state == ENTRY_VALID) && !passed64(now64, way.deadline);
        check_slot[i].key_hi = way.key_hi;
        check_slot[i].left   = (i < WAYS) ? check_left_q : LBW'(way.key_alt);
        check_slot[i].right  = (i < WAYS) ? LBW'(way.key_alt) : check_right_q;
        check_slot[i].group  = way.group;
        check_slot[i].gen    = way.gen;
      end else begin
        corr_stash_entry_t st;
        st = stash_entries[i-NW];
        check_slot[i].valid  = (st.state == ENTRY_VALID) && !passed64(now64, st.deadline);
        check_slot[i].key_hi = st.key[KEY_W-1:KEY_HI_LSB];
        check_slot[i].left   = st.key[LEFT_IDX_LSB+:LBW];
        check_slot[i].right  = st.key[RIGHT_IDX_LSB+:LBW];
        check_slot[i].group  = st.group;
        check_slot[i].gen    = st.gen;
      end
    end
    duplicate_found = 1'b0;
    for (int i = 0; i < NSLOT; i++) begin
      for (int j = i + 1; j < NSLOT; j++) begin
        if (check_slot[i].valid && (check_slot[i] == check_slot[j])) duplicate_found = 1'b1;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifdef FORMAL
  a_no_duplicate_formal :
  assert property (@(posedge clk) !rst_n || !check_valid_q || !duplicate_found);
`endif
`ifndef SYNTHESIS
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid_q |-> !duplicate_found);
`endif

endmodule
