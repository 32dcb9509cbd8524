// Simulation model of the ASAP7 fakeregfile_64x64 macro (one read port, one
// write port, registered read, bit write mask)
module fakeregfile_64x64 (
    input             rclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  localparam DEPTH = 64;

  reg [63:0] mem[0:DEPTH-1];
  integer row;

  // Write port
  // An unknown enable or address may have written any row, so the whole
  // array goes unknown.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) mem[row] <= {64{1'bx}};
    end
  end

  // Read port
  // The liberty view gives no result for a read and a write of one row at
  // the same edge, so the read returns X to catch a design that relies on
  // it. The check assumes both ports on one clock, as ilo_ram_tiled has them.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      if (wen_in !== 1'b0 && raddr_in === waddr_in) begin
        $display("warning: %m: read and write of row %0d at the same edge", raddr_in);
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
