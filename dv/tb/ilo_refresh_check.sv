// Refresh limit of every bank as a concurrent assertion, bound into each channel
`include "ilo_assert.svh"

module ilo_refresh_check
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID  = 4,
    localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID
) (
    input logic           clk_i,
    input logic           rst_ni,
    input timing_cfg_t    timing_i,
    input sched_cfg_t     sched_cfg_i,
    input logic           init_done_i,
    input phy_cmd_slots_t cmd_i,
    input phy_alert_t     alert_i
);

  localparam int unsigned BankIdxW = $clog2(NumBanks);
  localparam int unsigned History = 1 << LAT_W;

  typedef logic signed [7:0] debt_t;

  // We count like the stack: one refresh owed per bank every t_refi from the
  // first refresh on the PHY, one paid by each REFPB of the bank and each
  // REFAB, and credit for refreshes pulled in only down to minus the limit.
  // The count restarts whenever refresh is off or its settings change.
  logic                  active;
  logic                  started_q;
  logic [REFI_W-1:0]     boundary_q;
  sched_cfg_t            cfg_q;
  logic [REFI_W-1:0]     refi_q;
  debt_t [NumBanks-1:0]  debt_q;
  debt_t                 limit;

  assign limit  = debt_t'(sched_cfg_i.ref_postpone);
  assign active = rst_ni && sched_cfg_i.ref_enable && init_done_i
                  && sched_cfg_i.ref_mode == cfg_q.ref_mode
                  && sched_cfg_i.ref_postpone == cfg_q.ref_postpone
                  && timing_i.t_refi == refi_q;

  // Refresh in the maintenance slot this cycle
  phy_cmd_t mnt;
  logic     refpb;
  logic     refab;
  logic     clearing;

  assign mnt      = cmd_i[SLOT_MNT];
  assign refpb    = mnt.valid && mnt.cmd == CMD_REFPB;
  assign refab    = mnt.valid && mnt.cmd == CMD_REFAB;
  assign clearing = mnt.valid && mnt.cmd == CMD_MRW && mnt.mr_addr == MR_CLEAR_ADDR
                    && mnt.mr_data == MR_CLEAR_DATA;

  // The stack drops the failing command and everything after it until a
  // clearing write, and raises the alert alert_lat cycles later. We only
  // learn of the drop then, so the refreshes of the last cycles are kept and
  // owed again when the alert names their cycle.
  typedef struct packed {
    logic                valid;
    logic                all;
    logic [BankIdxW-1:0] bank;
  } seen_t;

  seen_t [History-1:0] seen_q;
  logic                dropping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      boundary_q <= '0;
      cfg_q      <= '0;
      refi_q     <= '0;
      debt_q     <= '0;
      seen_q     <= '0;
      dropping_q <= 1'b0;
    end else begin
      debt_t [NumBanks-1:0] debt;
      seen_t [History-1:0]  kept;
      seen_t                now;
      logic                 drop_now;

      cfg_q  <= sched_cfg_i;
      refi_q <= timing_i.t_refi;
      debt   = debt_q;
      kept   = seen_q;

      // Refreshes of the alert window, owed again
      drop_now = dropping_q;
      if (alert_i.valid) begin
        for (int age = 0; age < History; age++) begin
          if (age < int'(timing_i.alert_lat) && kept[age].valid) begin
            for (int b = 0; b < NumBanks; b++) begin
              if (kept[age].all || kept[age].bank == BankIdxW'(b)) debt[b] = debt[b] + 1'b1;
            end
            kept[age].valid = 1'b0;
          end
        end
        drop_now = 1'b1;
      end
      if (clearing) drop_now = 1'b0;

      // Ticks and payments
      if (!active) begin
        started_q <= 1'b0;
        debt = '0;
      end else if (!started_q && (refpb || refab) && !drop_now) begin
        started_q  <= 1'b1;
        boundary_q <= timing_i.t_refi - 1'b1;
        debt = '{default: debt_t'(1)};
      end else if (started_q) begin
        if (boundary_q == '0) begin
          boundary_q <= timing_i.t_refi - 1'b1;
          for (int b = 0; b < NumBanks; b++) debt[b] = debt[b] + 1'b1;
        end else begin
          boundary_q <= boundary_q - 1'b1;
        end
      end

      now = '0;
      if ((refpb || refab) && !drop_now && active) begin
        now.valid = 1'b1;
        now.all   = refab;
        now.bank  = mnt.bank[BankIdxW-1:0];
        for (int b = 0; b < NumBanks; b++) begin
          if ((refab || now.bank == BankIdxW'(b)) && debt[b] > -limit) debt[b] = debt[b] - 1'b1;
        end
      end
      seen_q     <= {kept[History-2:0], now};
      dropping_q <= drop_now;
      debt_q     <= debt;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    `ILO_ASSERT(ref_limit_kept, !(started_q && active) || debt_q[b] <= limit + debt_t'(1))
  end

endmodule

bind ilo_channel ilo_refresh_check #(
    .NUM_SID(NUM_SID)
) u_refresh_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .timing_i   (timing_i),
    .sched_cfg_i(sched_cfg_i),
    .init_done_i(init_done_i),
    .cmd_i      (phy_cmd_o),
    .alert_i    (phy_alert_i)
);
