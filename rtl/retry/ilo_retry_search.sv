// First set bit at or above a start index, else the lowest set bit
`include "ilo_assert.svh"

module ilo_retry_search #(
    parameter  int unsigned WIDTH = 48,
    localparam int unsigned IdxW  = $clog2(WIDTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] vec_i,
    input  logic [ IdxW-1:0] start_i,
    output logic [ IdxW-1:0] index_o
);

  typedef logic [IdxW-1:0] index_t;

  logic   [WIDTH-1:0] upper;
  index_t             low_idx;
  index_t             up_idx;
  logic               up_any;

  always_comb begin
    low_idx = '0;
    up_idx  = '0;
    up_any  = 1'b0;
    for (int unsigned i = 0; i < WIDTH; i++) upper[i] = vec_i[i] && (index_t'(i) >= start_i);
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (vec_i[i]) low_idx = index_t'(i);
      if (upper[i]) begin
        up_idx = index_t'(i);
        up_any = 1'b1;
      end
    end
  end

  assign index_o = up_any ? up_idx : low_idx;

  `ILO_ASSERT(search_hits_set_bit, (vec_i != '0) |-> vec_i[index_o])

endmodule
