// One read port, one write port RAM with a registered read
`include "ilo_assert.svh"

module ilo_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 576,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o
);

`ifdef ILO_RAM_MACRO
  ilo_ram_tiled #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tiled (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_data_i),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data_o)
  );
`else
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
    if (rd_en_i) rd_data_q <= mem_q[rd_addr_i];
  end

  assign rd_data_o = rd_data_q;
`endif

  `ILO_ASSERT(ram_wr_addr_range, !wr_en_i || (32'(wr_addr_i) < DEPTH))
  `ILO_ASSERT(ram_rd_addr_range, !rd_en_i || (32'(rd_addr_i) < DEPTH))
  `ILO_ASSERT_KNOWN(ram_wr_en_known, wr_en_i)
  `ILO_ASSERT_KNOWN(ram_rd_en_known, rd_en_i)

endmodule
