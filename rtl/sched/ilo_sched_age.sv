// Allocation-age matrix of one queue and its oldest-first pickers
`include "ilo_assert.svh"

module ilo_sched_age #(
    parameter int unsigned N        = 8,
    parameter int unsigned NUM_PICK = 3
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [       N-1:0]        alloc_i,
    input  logic [NUM_PICK-1:0][N-1:0] cand_i,
    output logic [NUM_PICK-1:0][N-1:0] win_o
);

  localparam int unsigned NumPairs = N * (N - 1) / 2;

  // One bit per pair (i, j) with i > j, set while entry i is the younger
  logic [NumPairs-1:0] younger_q;

  // older[i][j]: entry j was allocated before entry i
  logic [N-1:0][N-1:0] older;

  for (genvar i = 1; i < N; i++) begin : g_row
    for (genvar j = 0; j < i; j++) begin : g_col
      localparam int unsigned Pair = i * (i - 1) / 2 + j;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) younger_q[Pair] <= 1'b0;
        else if (alloc_i[i]) younger_q[Pair] <= 1'b1;
        else if (alloc_i[j]) younger_q[Pair] <= 1'b0;
      end

      assign older[i][j] = younger_q[Pair];
      assign older[j][i] = !younger_q[Pair];
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_diag
    assign older[i][i] = 1'b0;
  end

  // An entry wins when no older entry competes
  for (genvar p = 0; p < NUM_PICK; p++) begin : g_pick
    for (genvar i = 0; i < N; i++) begin : g_entry
      assign win_o[p][i] = cand_i[p][i] && ((cand_i[p] & older[i]) == '0);
    end

    `ILO_ASSERT_ONEHOT0(age_win_onehot, win_o[p])
    `ILO_ASSERT(age_win_subset, (win_o[p] & ~cand_i[p]) == '0)
    `ILO_ASSERT(age_win_exists, (cand_i[p] == '0) || (win_o[p] != '0))
  end

  `ILO_ASSERT_ONEHOT0(age_alloc_onehot, alloc_i)

endmodule
