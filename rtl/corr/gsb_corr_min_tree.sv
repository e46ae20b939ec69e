// ============================================================================
// gsb_corr_min_tree.sv : pipelined radix-4 earliest-entry selection
// ============================================================================

module gsb_corr_min_tree
  import gsb_corr_pkg::*;
#(
    parameter  int unsigned N         = 24,
    parameter  int unsigned SORT_W    = 29,
    parameter  int unsigned NP        = 1,
    parameter  type         payload_t = logic                   [7:0],
    localparam int unsigned IW        = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned LEVELS    = tree_levels(N)
) (
    input  logic                  clk,
    input  logic     [     N-1:0] in_valid,
    input  logic     [SORT_W-1:0] in_key      [ N],
    input  payload_t              in_payload  [ N],
    input  logic     [SORT_W-1:0] probe_key   [NP],
    output logic                  out_valid,
    output logic     [    IW-1:0] out_index,
    output payload_t              out_payload,
    output logic     [    NP-1:0] probe_first
);

  typedef struct packed {
    logic              valid;
    logic [IW-1:0]     index;
    logic [SORT_W-1:0] key;
    payload_t          payload;
  } node_t;

  // --------------------------------------------------------------------------
  // Levels
  // --------------------------------------------------------------------------

  // Each level compares groups of four in parallel and registers the winner.
  // Smaller key wins, then lower index. The probe keys travel beside the
  // levels and are compared with every input of the last one, which tells
  // whether a probe precedes the winner without lengthening the tree.
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN_COUNT = tree_count(N, l);
    localparam int unsigned OUT_COUNT = tree_count(N, l + 1);

    node_t             level_in [ IN_COUNT];
    node_t             level_q  [OUT_COUNT];
    logic [SORT_W-1:0] probe_in [       NP];

    if (l == 0) begin : g_inputs
      for (genvar i = 0; i < IN_COUNT; i++) begin : g_in
        assign level_in[i] = '{
                valid: in_valid[i],
                index: IW'(i),
                key: in_key[i],
                payload: in_payload[i]
            };
      end
      assign probe_in = probe_key;
    end else begin : g_chain
      for (genvar i = 0; i < IN_COUNT; i++) begin : g_in
        assign level_in[i] = g_level[l-1].level_q[i];
      end
      always_ff @(posedge clk) begin
        probe_in <= g_level[l-1].probe_in;
      end
    end

    for (genvar j = 0; j < OUT_COUNT; j++) begin : g_node
      node_t winner;

      always_comb begin
        logic wins;
        winner       = level_in[4*j];
        winner.valid = 1'b0;
        for (int a = 0; a < 4; a++) begin
          if (4 * j + a < IN_COUNT) begin
            wins = level_in[4*j+a].valid;
            for (int b = 0; b < 4; b++) begin
              if ((b != a) && (4 * j + b < IN_COUNT) && level_in[4*j+b].valid) begin
                if (b < a) wins &= level_in[4*j+a].key < level_in[4*j+b].key;
                else wins &= level_in[4*j+a].key <= level_in[4*j+b].key;
              end
            end
            if (wins) winner = level_in[4*j+a];
          end
        end
      end

      always_ff @(posedge clk) begin
        level_q[j] <= winner;
      end
    end

    if (l == LEVELS - 1) begin : g_probe
      logic [NP-1:0] first;

      always_comb begin
        for (int p = 0; p < NP; p++) begin
          first[p] = 1'b1;
          for (int a = 0; a < IN_COUNT; a++) begin
            if (level_in[a].valid && !(probe_in[p] < level_in[a].key)) first[p] = 1'b0;
          end
        end
      end

      always_ff @(posedge clk) begin
        probe_first <= first;
      end
    end
  end

  assign out_valid   = g_level[LEVELS-1].level_q[0].valid;
  assign out_index   = g_level[LEVELS-1].level_q[0].index;
  assign out_payload = g_level[LEVELS-1].level_q[0].payload;

endmodule
