// One-hot bank of a queue entry, from the stack ID, bank group and bank fields
`include "ilo_assert.svh"

module ilo_sched_bank_decode
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_BANKS = 64,
    localparam int unsigned NumSid    = (NUM_BANKS + BANKS_PER_SID - 1) / BANKS_PER_SID,
    localparam int unsigned NumBg     = 1 << BG_W,
    localparam int unsigned NumBa     = 1 << BA_W
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  bank_addr_t                 bank_i,
    output logic       [NUM_BANKS-1:0] hot_o
);

  logic [NumSid-1:0] sid_hot;
  logic [ NumBg-1:0] bg_hot;
  logic [ NumBa-1:0] ba_hot;

  // Field decodes, shared by every bank
  for (genvar s = 0; s < NumSid; s++) begin : g_sid
    assign sid_hot[s] = (bank_i.sid == sid_t'(s));
  end

  for (genvar g = 0; g < NumBg; g++) begin : g_bg
    assign bg_hot[g] = (bank_i.bg == bg_t'(g));
  end

  for (genvar a = 0; a < NumBa; a++) begin : g_ba
    assign ba_hot[a] = (bank_i.ba == ba_t'(a));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign hot_o[b] = sid_hot[b/BANKS_PER_SID] && bg_hot[(b/NumBa)%NumBg] && ba_hot[b%NumBa];
  end

  `ILO_ASSERT_ONEHOT0(bank_decode_onehot, hot_o)
  `ILO_ASSERT(bank_decode_in_range, (32'(bank_i) < NUM_BANKS) |-> (hot_o != '0))

endmodule
