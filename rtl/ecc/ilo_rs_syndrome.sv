// Syndromes S_j = r(alpha^j) of both codewords of a line
`include "ilo_assert.svh"

module ilo_rs_syndrome
  import ilo_pkg::*;
  import ilo_gf_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  line_data_t data_i,
    input  check_t     check_i,
    output line_synd_t synd_o
);

  // Constant multiplications fold into XOR trees
  for (genvar cw = 0; cw < NUM_CW; cw++) begin : g_cw
    for (genvar j = 0; j < RS_CHECK; j++) begin : g_synd
      always_comb begin
        synd_o[cw][j] = '0;
        for (int unsigned i = 0; i < RS_N; i++) begin
          synd_o[cw][j] ^= gf_mul(rs_symbol(data_i, check_i, cw, i), gf_exp(j * locator_power(i)));
        end
      end
    end
  end

  `ILO_ASSERT(synd_known, $isunknown({data_i, check_i}) || !$isunknown(synd_o))

endmodule
