// Systematic RS(36,32) encoder for both codewords of a line
`include "ilo_assert.svh"

module ilo_rs_enc
  import ilo_pkg::*;
  import ilo_gf_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  line_data_t data_i,
    output check_t     check_o
);

  for (genvar cw = 0; cw < NUM_CW; cw++) begin : g_cw
    for (genvar j = 0; j < RS_CHECK; j++) begin : g_check
      always_comb begin
        check_o[SYM_W*(RS_CHECK*cw+j)+:SYM_W] = '0;
        for (int unsigned i = 0; i < RS_K; i++) begin
          check_o[SYM_W*(RS_CHECK*cw+j)+:SYM_W] ^=
              gf_mul(data_i[SYM_W*(RS_K*cw+i)+:SYM_W], RS_ENC_MATRIX[i][j]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Every encoded word is a codeword
  line_synd_t recheck_synd;

  ilo_rs_syndrome u_recheck (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (data_i),
      .check_i(check_o),
      .synd_o (recheck_synd)
  );

  `ILO_ASSERT(enc_codeword, $isunknown(data_i) || recheck_synd == '0)
`endif

endmodule
