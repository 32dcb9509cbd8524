// Line address to stack address, with optional bank XOR hashing
`include "ilo_assert.svh"

module ilo_addr_map
  import ilo_pkg::*;
#(
    parameter int unsigned NUM_SID = 4
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // Line bits above the mapped capacity are dropped, as AXI address bits
    // above ADDR_W are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  line_addr_t line_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       bank_hash_i,
    output dram_addr_t addr_o
);

  localparam int unsigned SidBits = $clog2(NUM_SID);
  localparam int unsigned ColLsb = BG_W;
  localparam int unsigned BaLsb = ColLsb + COL_W;
  localparam int unsigned SidLsb = BaLsb + BA_W;
  localparam int unsigned RowLsb = SidLsb + SidBits;

  bg_t  bg;
  ba_t  ba;
  sid_t sid;
  row_t row;

  // Field slices
  assign bg  = line_i[0+:BG_W];
  assign ba  = line_i[BaLsb+:BA_W];
  assign row = line_i[RowLsb+:ROW_W];

  if (SidBits > 0) begin : g_sid
    assign sid = sid_t'(line_i[SidLsb+:SidBits]);
  end else begin : g_one_sid
    assign sid = '0;
  end

  // Bank hash
  always_comb begin
    addr_o.col = line_i[ColLsb+:COL_W];
    addr_o.row = row;
    addr_o.bank.sid = sid;
    addr_o.bank.bg = bg;
    addr_o.bank.ba = ba;
    if (bank_hash_i) begin
      addr_o.bank.ba = ba ^ row[0+:BA_W];
      addr_o.bank.bg = bg ^ row[BA_W+:BG_W];
    end
  end

  `ILO_ASSERT(map_sid_range, 32'(addr_o.bank.sid) < NUM_SID)
  `ILO_ASSERT_KNOWN(map_hash_known, bank_hash_i)

endmodule
