// GF(2^8) arithmetic, RS(36,32) constants and ECC result types
package ilo_gf_pkg;

  import ilo_pkg::*;
  import ilo_gf_table_pkg::*;

  localparam logic [8:0] GF_POLY = 9'h11D;
  localparam int unsigned GF_ORDER = 255;
  localparam int unsigned SYM_W = 8;
  localparam int unsigned PROD_W = 2 * SYM_W - 1;

  // Register stages of ilo_rs_correct
  localparam int unsigned RS_CORRECT_STAGES = 4;

  typedef enum logic [1:0] {
    ECC_CLEAN         = 2'd0,
    ECC_CORRECTED     = 2'd1,
    ECC_UNCORRECTABLE = 2'd2
  } ecc_status_e;

  // Index i is codeword symbol i: data symbols 0 to 31, then check 0 to 3
  typedef symbol_t [RS_N-1:0] rs_word_t;
  typedef logic [RS_N-1:0] rs_mask_t;

  // Index j is S_j = r(alpha^j)
  typedef symbol_t [RS_CHECK-1:0] rs_synd_t;
  typedef rs_synd_t [NUM_CW-1:0] line_synd_t;
  typedef ecc_status_e [NUM_CW-1:0] line_status_t;

  // Poison check pattern, XORed onto the check symbols of both codewords.
  // Its syndrome (75, 00, 00, A4) is four symbol errors away from every
  // codeword, so a poisoned line stays uncorrectable even with one more
  // symbol error on top (dv/ecc/gen_rs_vectors.py picks and checks it).
  localparam check_t POISON_CHECK = 64'h2268447b_2268447b;

  function automatic symbol_t gf_mul(symbol_t a, symbol_t b);
    logic [PROD_W-1:0] prod;
    prod = '0;
    for (int unsigned i = 0; i < SYM_W; i++) begin
      prod ^= ({PROD_W{b[i]}} & (PROD_W'(a) << i));
    end
    for (int unsigned i = PROD_W - 1; i >= SYM_W; i--) begin
      if (prod[i]) prod ^= PROD_W'(GF_POLY) << (i - SYM_W);
    end
    return prod[SYM_W-1:0];
  endfunction

  function automatic symbol_t gf_exp(int unsigned power);
    return GF_EXP[power%GF_ORDER];
  endfunction

  function automatic symbol_t gf_inv(symbol_t a);
    return GF_INV[a];
  endfunction

  // Locator of codeword symbol i is alpha^(35-i)
  function automatic int unsigned locator_power(int unsigned symbol);
    return RS_N - 1 - symbol;
  endfunction

  // Symbol i of codeword c from a line and its check bits
  function automatic symbol_t rs_symbol(line_data_t data, check_t check, int unsigned cw,
                                        int unsigned symbol);
    if (symbol < RS_K) return data[SYM_W*(RS_K*cw+symbol)+:SYM_W];
    return check[SYM_W*(RS_CHECK*cw+symbol-RS_K)+:SYM_W];
  endfunction

  // Even parity of each beat group: group g holds bits 4(g mod 2) to
  // 4(g mod 2)+3 of every symbol of codeword g div 2
  function automatic beat_par_t beat_parity(line_data_t data, check_t check);
    beat_par_t par;
    symbol_t   sym;
    par = '0;
    for (int unsigned g = 0; g < BEAT_GROUPS; g++) begin
      for (int unsigned i = 0; i < RS_N; i++) begin
        sym = rs_symbol(data, check, g / 2, i);
        par[g] ^= ^sym[(SYM_W/2)*(g%2)+:SYM_W/2];
      end
    end
    return par;
  endfunction

  // Check symbols contributed by data symbol i: x^(35-i) mod g(x), with
  // g(x) = (x + 1)(x + alpha)(x + alpha^2)(x + alpha^3)
  typedef symbol_t [RS_K-1:0][RS_CHECK-1:0] rs_enc_matrix_t;

  function automatic rs_enc_matrix_t rs_enc_matrix();
    symbol_t [RS_CHECK:0] gen;
    symbol_t [RS_CHECK-1:0] rem;
    symbol_t top;
    rs_enc_matrix_t matrix;

    // gen[k] is the coefficient of x^k
    gen = '0;
    gen[0] = 8'h01;
    for (int unsigned r = 0; r < RS_CHECK; r++) begin
      for (int unsigned k = RS_CHECK; k > 0; k--) begin
        gen[k] = gen[k-1] ^ gf_mul(gen[k], gf_exp(r));
      end
      gen[0] = gf_mul(gen[0], gf_exp(r));
    end

    // rem[k] is the coefficient of x^k, starting from x^4 mod g
    for (int unsigned k = 0; k < RS_CHECK; k++) rem[k] = gen[k];
    for (int unsigned degree = RS_CHECK; degree < RS_N; degree++) begin
      for (int unsigned j = 0; j < RS_CHECK; j++) begin
        matrix[RS_N-1-degree][j] = rem[RS_CHECK-1-j];
      end
      top = rem[RS_CHECK-1];
      for (int unsigned k = RS_CHECK - 1; k > 0; k--) rem[k] = rem[k-1] ^ gf_mul(top, gen[k]);
      rem[0] = gf_mul(top, gen[0]);
    end
    return matrix;
  endfunction

  localparam rs_enc_matrix_t RS_ENC_MATRIX = rs_enc_matrix();

endpackage
