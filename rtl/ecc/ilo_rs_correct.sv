// Error pattern of one RS(36,32) codeword from its syndromes, in four stages.
// We solve the locator directly (Peterson for up to two errors) without a
// division: the two-error locator is kept unnormalized as
// D x^2 + N1 x + N2, its roots are searched over the 36 valid positions in
// parallel, and Forney's values reduce to e = A X + B with one inverse of N1.
// Anything that is not exactly one or exactly two consistent errors inside
// the codeword is reported uncorrectable with an all-zero pattern.
`include "ilo_assert.svh"

module ilo_rs_correct
  import ilo_pkg::*;
  import ilo_gf_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  rs_synd_t    synd_i,
    output rs_word_t    err_o,
    output rs_mask_t    mask_o,
    output ecc_status_e status_o
);

  // Stage 1: determinant and numerators
  symbol_t s0_1_q;
  symbol_t s1_1_q;
  symbol_t det_1_q;
  symbol_t num1_1_q;
  symbol_t num2_1_q;
  logic    zero_1_q;

  always_ff @(posedge clk_i) begin
    s0_1_q   <= synd_i[0];
    s1_1_q   <= synd_i[1];
    det_1_q  <= gf_mul(synd_i[1], synd_i[1]) ^ gf_mul(synd_i[0], synd_i[2]);
    num1_1_q <= gf_mul(synd_i[1], synd_i[2]) ^ gf_mul(synd_i[0], synd_i[3]);
    num2_1_q <= gf_mul(synd_i[1], synd_i[3]) ^ gf_mul(synd_i[2], synd_i[2]);
    zero_1_q <= (synd_i == '0);
  end

  // Stage 2: root search, inverse of N1
  rs_mask_t root_one;
  rs_mask_t root_two;

  for (genvar i = 0; i < RS_N; i++) begin : g_search
    symbol_t one_term;
    symbol_t square_term;
    symbol_t linear_term;

    assign one_term    = gf_mul(s0_1_q, gf_exp(locator_power(i)));
    assign square_term = gf_mul(det_1_q, gf_exp(2 * locator_power(i)));
    assign linear_term = gf_mul(num1_1_q, gf_exp(locator_power(i)));
    assign root_one[i] = (one_term == s1_1_q);
    assign root_two[i] = ((square_term ^ linear_term ^ num2_1_q) == '0);
  end

  rs_mask_t root_one_2_q;
  rs_mask_t root_two_2_q;
  symbol_t  s0_2_q;
  symbol_t  det_s0_2_q;
  symbol_t  det_s1_2_q;
  symbol_t  num1_inv_2_q;
  logic     one_ok_2_q;
  logic     two_ok_2_q;
  logic     zero_2_q;

  // One error needs D = 0 and also N1 = 0 (S0*S3 = S1*S2), else syndromes
  // such as 1, 1, 1, 0 pass for a single error. Two errors need a locator of
  // degree exactly two (N2 != 0) and a nonzero Forney denominator (N1 != 0).
  always_ff @(posedge clk_i) begin
    root_one_2_q <= root_one;
    root_two_2_q <= root_two;
    s0_2_q       <= s0_1_q;
    det_s0_2_q   <= gf_mul(det_1_q, s0_1_q);
    det_s1_2_q   <= gf_mul(det_1_q, s1_1_q);
    num1_inv_2_q <= gf_inv(num1_1_q);
    one_ok_2_q   <= (det_1_q == '0) && (num1_1_q == '0) && (s0_1_q != '0);
    two_ok_2_q   <= (det_1_q != '0) && (num1_1_q != '0) && (num2_1_q != '0);
    zero_2_q     <= zero_1_q;
  end

  // Stage 3: value coefficients, root counts
  // Saturating count (0, 1, 2, 3 or more) as a balanced tree
  localparam int unsigned CountLeaves = 64;

  function automatic logic [1:0] count_roots(rs_mask_t roots);
    logic [CountLeaves-1:0][1:0] node;
    logic [2:0] sum;
    node = '0;
    for (int unsigned i = 0; i < RS_N; i++) node[i] = {1'b0, roots[i]};
    for (int unsigned step = 1; step < CountLeaves; step *= 2) begin
      for (int unsigned i = 0; i < CountLeaves; i += 2 * step) begin
        sum = {1'b0, node[i]} + {1'b0, node[i+step]};
        node[i] = sum[2] ? 2'd3 : sum[1:0];
      end
    end
    return node[0];
  endfunction

  rs_mask_t root_one_3_q;
  rs_mask_t root_two_3_q;
  symbol_t  s0_3_q;
  symbol_t  coef_a_3_q;
  symbol_t  coef_b_3_q;
  logic     one_ok_3_q;
  logic     two_ok_3_q;
  logic     zero_3_q;

  // e(X) = (S0 X + S1 + S0 sigma1) / sigma1 with sigma1 = N1 / D
  always_ff @(posedge clk_i) begin
    root_one_3_q <= root_one_2_q;
    root_two_3_q <= root_two_2_q;
    s0_3_q       <= s0_2_q;
    coef_a_3_q   <= gf_mul(det_s0_2_q, num1_inv_2_q);
    coef_b_3_q   <= gf_mul(det_s1_2_q, num1_inv_2_q) ^ s0_2_q;
    one_ok_3_q   <= one_ok_2_q && (count_roots(root_one_2_q) == 2'd1);
    two_ok_3_q   <= two_ok_2_q && (count_roots(root_two_2_q) == 2'd2);
    zero_3_q     <= zero_2_q;
  end

  // Stage 4: pattern and status
  rs_word_t value_two;
  rs_mask_t value_zero;
  logic     values_ok;

  for (genvar i = 0; i < RS_N; i++) begin : g_value
    assign value_two[i]  = gf_mul(coef_a_3_q, gf_exp(locator_power(i))) ^ coef_b_3_q;
    assign value_zero[i] = (value_two[i] == '0);
  end

  assign values_ok = ((root_two_3_q & value_zero) == '0);

  always_ff @(posedge clk_i) begin
    if (zero_3_q) begin
      err_o    <= '0;
      mask_o   <= '0;
      status_o <= ECC_CLEAN;
    end else if (one_ok_3_q) begin
      for (int unsigned i = 0; i < RS_N; i++) err_o[i] <= root_one_3_q[i] ? s0_3_q : '0;
      mask_o   <= root_one_3_q;
      status_o <= ECC_CORRECTED;
    end else if (two_ok_3_q && values_ok) begin
      for (int unsigned i = 0; i < RS_N; i++) err_o[i] <= root_two_3_q[i] ? value_two[i] : '0;
      mask_o   <= root_two_3_q;
      status_o <= ECC_CORRECTED;
    end else begin
      err_o    <= '0;
      mask_o   <= '0;
      status_o <= ECC_UNCORRECTABLE;
    end
  end

  `ILO_ASSERT(correct_one_or_two, status_o != ECC_CORRECTED || $countones(mask_o) inside {1, 2})
  `ILO_ASSERT(correct_mask_matches, status_o != ECC_CORRECTED || (mask_o == '0) == (err_o == '0))
  `ILO_ASSERT(correct_not_both, !(one_ok_3_q && two_ok_3_q))

endmodule
