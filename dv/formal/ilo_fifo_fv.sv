// Formal harness of ilo_fifo: a shift-register model of the same FIFO
module ilo_fifo_fv #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i
);

  // Formal runs start in reset
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
`endif

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic              in_ready;
  logic              out_valid;
  logic [WIDTH-1:0]  out_data;
  logic [CountW-1:0] count;

  ilo_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Model: entry 0 is the head, entries shift down on a pop
  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  logic [CountW-1:0] model_count_q;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= '0;
      model_count_q <= '0;
    end else begin
      logic [DEPTH-1:0][WIDTH-1:0] next;
      logic [CountW-1:0] fill;
      next = model_q;
      fill = model_count_q;
      if (pop) begin
        for (int unsigned i = 0; i + 1 < DEPTH; i++) next[i] = next[i+1];
        fill = fill - 1'b1;
      end
      if (push) next[fill] = in_data_i;
      model_q <= next;
      model_count_q <= push ? fill + 1'b1 : fill;
    end
  end

  // Nothing lost, duplicated or reordered
  fifo_count: assert property (@(posedge clk_i) disable iff (!rst_ni) (count == model_count_q));
  fifo_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               (in_ready == (model_count_q != CountW'(DEPTH))));
  fifo_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               (out_valid == (model_count_q != '0)));
  fifo_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               (!out_valid || out_data == model_q[0]));

  // Inductive strengthening: the RAM from the read pointer on holds the model
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  logic image_ok;

  always_comb begin
    image_ok = 1'b1;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (CountW'(i) < model_count_q &&
          u_dut.mem_q[PtrW'((int'(u_dut.rd_ptr_q) + i) % DEPTH)] != model_q[i]) image_ok = 1'b0;
    end
    if (PtrW'((int'(u_dut.rd_ptr_q) + int'(model_count_q)) % DEPTH) != u_dut.wr_ptr_q) image_ok = 1'b0;
  end

  fifo_image: assert property (@(posedge clk_i) disable iff (!rst_ni) (image_ok));

endmodule
