// RAM built from register-file macros for the layout flow, selected in
// ilo_ram_1r1w by ILO_RAM_MACRO. Depth picks the macro, width is tiled.
module ilo_ram_tiled #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 576,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o
);

  localparam int unsigned TileW = (DEPTH == 32) ? 46 : 64;
  localparam int unsigned Tiles = (WIDTH + TileW - 1) / TileW;
  localparam int unsigned PadW = Tiles * TileW;

  logic [PadW-1:0] wr_data_pad;
  logic [PadW-1:0] rd_data_pad;

  assign wr_data_pad = PadW'(wr_data_i);
  assign rd_data_o = rd_data_pad[WIDTH-1:0];

  for (genvar t = 0; t < Tiles; t++) begin : g_tile
    if (DEPTH == 64) begin : g_64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_pad[t*TileW+:TileW]),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_pad[t*TileW+:TileW]),
          .wmask_in ({TileW{1'b1}})
      );
    end else if (DEPTH == 128) begin : g_128
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_pad[t*TileW+:TileW]),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_pad[t*TileW+:TileW]),
          .wmask_in ({TileW{1'b1}})
      );
    end else begin : g_32
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_pad[t*TileW+:TileW]),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_pad[t*TileW+:TileW]),
          .wmask_in ({TileW{1'b1}})
      );
    end
  end

endmodule
