// RS(36,32) line decoder with a zero-syndrome fast path. The syndromes of
// both codewords are registered in the first stage. In the second, a line
// whose syndromes are all zero leaves at once when the correction pipeline
// holds nothing older; every other line goes through the correction
// pipeline, so a clean line behind a corrected one keeps its place.
`include "ilo_assert.svh"

module ilo_rs_dec
  import ilo_pkg::*;
  import ilo_gf_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  line_data_t                data_i,
    input  check_t                    check_i,
    input  logic         [SIDE_W-1:0] side_i,
    output logic                      valid_o,
    output line_data_t                data_o,
    output check_t                    check_o,
    output line_status_t              status_o,
    output sym_mask_t                 sym_mask_o,
    output logic         [SIDE_W-1:0] side_o
);

  localparam int unsigned Stages = RS_CORRECT_STAGES;

  // Syndrome stage
  line_synd_t synd;

  ilo_rs_syndrome u_synd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (data_i),
      .check_i(check_i),
      .synd_o (synd)
  );

  logic                    in_valid_q;
  line_data_t              in_data_q;
  check_t                  in_check_q;
  logic       [SIDE_W-1:0] in_side_q;
  line_synd_t              in_synd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_valid_q <= 1'b0;
    else in_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    in_data_q  <= data_i;
    in_check_q <= check_i;
    in_side_q  <= side_i;
    in_synd_q  <= synd;
  end

  // Zero check and fast path select
  logic [Stages-1:0] slow_valid_q;
  logic              slow_busy;
  logic              fast;
  logic              enter_slow;

  assign slow_busy  = (slow_valid_q != '0);
  assign fast       = in_valid_q && (in_synd_q == '0) && !slow_busy;
  assign enter_slow = in_valid_q && !fast;

  // Correction pipeline, both codewords side by side
  rs_word_t    [NUM_CW-1:0] err;
  rs_mask_t    [NUM_CW-1:0] err_mask;
  ecc_status_e [NUM_CW-1:0] err_status;

  for (genvar cw = 0; cw < NUM_CW; cw++) begin : g_cw
    ilo_rs_correct u_correct (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .synd_i  (in_synd_q[cw]),
        .err_o   (err[cw]),
        .mask_o  (err_mask[cw]),
        .status_o(err_status[cw])
    );
  end

  // Matching delay for the line itself
  line_data_t [Stages-1:0] slow_data_q;
  check_t [Stages-1:0] slow_check_q;
  logic [Stages-1:0][SIDE_W-1:0] slow_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slow_valid_q <= '0;
    else slow_valid_q <= {slow_valid_q[Stages-2:0], enter_slow};
  end

  always_ff @(posedge clk_i) begin
    slow_data_q[0]  <= in_data_q;
    slow_check_q[0] <= in_check_q;
    slow_side_q[0]  <= in_side_q;
    for (int unsigned s = 1; s < Stages; s++) begin
      slow_data_q[s]  <= slow_data_q[s-1];
      slow_check_q[s] <= slow_check_q[s-1];
      slow_side_q[s]  <= slow_side_q[s-1];
    end
  end

  // Apply the error pattern
  line_data_t fixed_data;
  check_t     fixed_check;
  sym_mask_t  fixed_mask;

  always_comb begin
    fixed_data  = slow_data_q[Stages-1];
    fixed_check = slow_check_q[Stages-1];
    for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
      for (int unsigned i = 0; i < RS_K; i++) begin
        fixed_data[SYM_W*(RS_K*cw+i)+:SYM_W] ^= err[cw][i];
      end
      for (int unsigned j = 0; j < RS_CHECK; j++) begin
        fixed_check[SYM_W*(RS_CHECK*cw+j)+:SYM_W] ^= err[cw][RS_K+j];
      end
      fixed_mask[RS_N*cw+:RS_N] = err_mask[cw];
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_o <= 1'b0;
    else valid_o <= fast || slow_valid_q[Stages-1];
  end

  always_ff @(posedge clk_i) begin
    if (fast) begin
      data_o  <= in_data_q;
      check_o <= in_check_q;
      for (int unsigned cw = 0; cw < NUM_CW; cw++) status_o[cw] <= ECC_CLEAN;
      sym_mask_o <= '0;
      side_o     <= in_side_q;
    end else begin
      data_o     <= fixed_data;
      check_o    <= fixed_check;
      status_o   <= err_status;
      sym_mask_o <= fixed_mask;
      side_o     <= slow_side_q[Stages-1];
    end
  end

  `ILO_ASSERT_KNOWN(dec_valid_known, valid_o)
  `ILO_ASSERT(dec_status_known, !valid_o || !$isunknown(status_o))
  `ILO_ASSERT(dec_one_path, !(fast && slow_valid_q[Stages-1]))

`ifndef SYNTHESIS
  // Every line leaves in arrival order after exactly the fast or the slow
  // latency, and none is held longer
  localparam int unsigned FastLatency = 2;
  localparam int unsigned SlowLatency = FastLatency + Stages;

  int unsigned cycle_q;
  int unsigned arrivals_q     [$];
  logic        oldest_present;
  int unsigned oldest_age;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      arrivals_q.delete();
    end else begin
      cycle_q <= cycle_q + 1;
      if (valid_o && arrivals_q.size() != 0) void'(arrivals_q.pop_front());
      if (valid_i) arrivals_q.push_back(cycle_q);
    end
  end

  always_comb begin
    oldest_present = (arrivals_q.size() != 0);
    oldest_age = oldest_present ? cycle_q - arrivals_q[0] : 0;
  end

  `ILO_ASSERT(dec_no_line_lost, !oldest_present || oldest_age <= SlowLatency)
  `ILO_ASSERT(
      dec_in_order,
      !valid_o || (oldest_present && (oldest_age == FastLatency || oldest_age == SlowLatency)))

  // A line that leaves clean or corrected is a codeword again
  line_synd_t out_synd;

  ilo_rs_syndrome u_recheck (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (data_o),
      .check_i(check_o),
      .synd_o (out_synd)
  );

  for (genvar cw = 0; cw < NUM_CW; cw++) begin : g_recheck
    `ILO_ASSERT(dec_output_codeword,
                !valid_o || status_o[cw] == ECC_UNCORRECTABLE || out_synd[cw] == '0)
    `ILO_ASSERT(dec_mask_status,
                !valid_o || (status_o[cw] == ECC_CORRECTED) == (sym_mask_o[RS_N*cw+:RS_N] != '0))
  end
`endif

endmodule
