// Command window of the retry engine. We keep a row for every cycle with a
// read, write, refresh or mode-register write other than the clearing write
// on the PHY, each part with its own stamp and owed mark. An alert or a
// write-parity error marks parts owed by their age, a replay takes the stamp
// of its new cycle on the PHY, and rows retire in order once both parts are
// past their horizon and neither is owed.
// A replay updates its row only in its cycle on the PHY, and a bypass shows
// the row in that cycle as if the grant had already cleared it.
`include "ilo_assert.svh"

module ilo_retry_window
  import ilo_pkg::*;
  import ilo_retry_pkg::*;
#(
    parameter  int unsigned WIN_DEPTH = 48,
    parameter  int unsigned NUM_BANKS = 64,
    localparam int unsigned PtrW      = $clog2(WIN_DEPTH),
    localparam int unsigned HorizonW  = LAT_W + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Ages in cycles after the command
    input  logic        [ HorizonW-1:0] horizon_i,
    input  logic        [ HorizonW-1:0] write_horizon_i,
    input  logic        [ HorizonW-1:0] alert_age_i,
    input  logic        [ HorizonW-1:0] wpe_age_i,
    // Registered error returns and the fatal state of the engine
    input  phy_alert_t                  alert_i,
    input  logic                        wpe_i,
    input  logic                        fatal_i,
    input  logic                        fatal_now_i,
    // Commands on the PHY, with the open row of the column command's bank
    input  phy_cmd_t                    col_cmd_i,
    input  phy_cmd_t                    mnt_cmd_i,
    input  row_t                        col_row_i,
    input  col_issue_t                  col_issue_i,
    // Replay granted in the previous cycle, now on the PHY
    input  logic                        replayed_col_i,
    input  logic                        replayed_mnt_i,
    input  logic        [     PtrW-1:0] replayed_ptr_i,
    // Rows and marks, read by the engine's searches
    output win_row_t    [WIN_DEPTH-1:0] rows_o,
    output logic        [WIN_DEPTH-1:0] row_valid_o,
    output logic        [WIN_DEPTH-1:0] col_valid_o,
    output logic        [WIN_DEPTH-1:0] col_owed_o,
    output logic        [WIN_DEPTH-1:0] replay_owed_o,
    output logic        [     PtrW-1:0] head_o,
    output logic                        ref_back_o,
    output logic                        wpe_mark_o,
    output logic                        wpe_spent_o,
    output wr_tag_t                     wpe_write_o,
    output logic                        room_o,
    output logic                        empty_o,
    output wr_confirm_t                 wr_confirm_o,
    input  rd_tag_t                     owed_query_i,
    output logic                        owed_hit_o,
    output phy_cmd_t                    owed_back_o,
    output logic        [NUM_BANKS-1:0] ref_cancel_o,
    output logic                        refab_cancel_o
);

  // Cycles past the later latency: one for the registered error inputs, one spare
  localparam int unsigned Margin = 2;
  localparam int unsigned MaxResends = 3;
  // Rows kept back from the other sources, which get enough for the longest
  // horizon at one command per cycle. Room is registered, so a grant in
  // flight may still land once it falls.
  localparam int unsigned Reserve = 12;
  // Cycles after a fatal error for which dropped reads stay owed. Every
  // decision point is at most 39 cycles after its read.
  localparam int unsigned FatalHold = 63;
  localparam int CountW = $clog2(WIN_DEPTH + 1);
  localparam int BankIdxW = $clog2(NUM_BANKS);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [1:0] resend_t;
  typedef logic [$clog2(FatalHold+1)-1:0] hold_t;

  if (STAMP_W != HorizonW) begin : g_stamp_check
    $error("Stamps must have the width of the horizon");
  end

  if (WIN_DEPTH < (1 << LAT_W) + Margin + 2 + Reserve) begin : g_depth_check
    $error("WIN_DEPTH must hold every row inside the longest horizon");
  end

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (ptr == ptr_t'(WIN_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic dropping_q;
  logic clear_now;
  logic insert_owed;

  assign clear_now   = mnt_cmd_i.valid && is_clear(mnt_cmd_i);
  assign insert_owed = dropping_q || alert_i.valid;

  // Window state
  win_row_t [WIN_DEPTH-1:0] rows_q;
  logic     [WIN_DEPTH-1:0] row_valid_q;
  logic     [WIN_DEPTH-1:0] col_valid_q;
  logic     [WIN_DEPTH-1:0] mnt_valid_q;
  logic     [WIN_DEPTH-1:0] col_owed_q;
  logic     [WIN_DEPTH-1:0] mnt_owed_q;
  logic     [WIN_DEPTH-1:0] col_old_q;
  logic     [WIN_DEPTH-1:0] mnt_old_q;
  resend_t  [WIN_DEPTH-1:0] resends_q;
  ptr_t                     head_q;
  ptr_t                     tail_q;
  count_t                   count_q;
  stamp_t                   now_q;


  logic                     ins_col;
  logic                     ins_mnt;
  logic                     insert;

  // Replayed commands now on the PHY update their own row instead of a new
  // one. Clearing writes take no row, because nothing is ever owed for them,
  // and a row behind an owed one would stay until its replay.
  assign ins_col = col_cmd_i.valid && !replayed_col_i;
  assign ins_mnt = mnt_cmd_i.valid && !replayed_mnt_i && !clear_now;
  assign insert  = ins_col || ins_mnt;

  // Rows of the replays now on the PHY. The grant is kept away from the
  // marks, because it is the last signal of the channel to settle, so in
  // this cycle their owed and past-horizon flags still hold the values from
  // before the grant. We read them through this bypass as cleared and with
  // an age of zero.
  logic [WIN_DEPTH-1:0] col_replayed;
  logic [WIN_DEPTH-1:0] mnt_replayed;
  logic [WIN_DEPTH-1:0] col_owed;
  logic [WIN_DEPTH-1:0] mnt_owed;
  logic [WIN_DEPTH-1:0] col_old;
  logic [WIN_DEPTH-1:0] mnt_old;

  always_comb begin
    col_replayed = '0;
    mnt_replayed = '0;
    if (replayed_col_i) col_replayed[replayed_ptr_i] = 1'b1;
    if (replayed_mnt_i) mnt_replayed[replayed_ptr_i] = 1'b1;
  end

  assign col_owed = col_owed_q & ~col_replayed;
  assign mnt_owed = mnt_owed_q & ~mnt_replayed;
  assign col_old  = col_old_q & ~col_replayed;
  assign mnt_old  = mnt_old_q & ~mnt_replayed;

  // After a fatal error nothing is replayed, but the reads that the stack
  // dropped keep their marks for FatalHold cycles. The read data path then
  // still takes them as dropped at their decision points, and not as link
  // failures. The marks are cleared together once the hold runs out.
  hold_t fatal_hold_q;
  logic  keep_reads;

  assign keep_reads = fatal_now_i || (fatal_hold_q != '0);

  // Nothing but a read or a refresh becomes owed from the fatal alert's cycle
  logic fatal_any;

  assign fatal_any = fatal_i || fatal_now_i;

  // Ages, horizon flags and error marks per row
  logic [WIN_DEPTH-1:0] col_settled;
  logic [WIN_DEPTH-1:0] mnt_settled;
  logic [WIN_DEPTH-1:0] col_mark;
  logic [WIN_DEPTH-1:0] mnt_mark;
  logic [WIN_DEPTH-1:0] wpe_mark;
  logic [WIN_DEPTH-1:0] wpe_spent;
  logic [WIN_DEPTH-1:0] col_is_rd;
  logic [WIN_DEPTH-1:0] mnt_is_ref;
  logic [WIN_DEPTH-1:0] mnt_is_mrw;

  always_comb begin
    for (int unsigned i = 0; i < WIN_DEPTH; i++) begin
      stamp_t col_age;
      stamp_t mnt_age;
      logic   col_live;
      logic   mnt_live;
      logic   wpe_hit;
      col_age = col_replayed[i] ? '0 : now_q - rows_q[i].col_stamp;
      mnt_age = mnt_replayed[i] ? '0 : now_q - rows_q[i].mnt_stamp;
      col_is_rd[i] = (rows_q[i].col_cmd.cmd == CMD_RD);

      // A write stays until its data has left the buffer, so that its entry
      // cannot be refilled before the read at WL - 2
      col_settled[i] = col_old[i] || (col_is_rd[i] ? (col_age >= horizon_i) :
                                                     (col_age >= write_horizon_i));
      mnt_settled[i] = mnt_old[i] || (mnt_age >= horizon_i);
      col_live = row_valid_q[i] && col_valid_q[i] && !col_old[i];
      mnt_live = row_valid_q[i] && mnt_valid_q[i] && !mnt_old[i];
      mnt_is_ref[i] = is_refresh(mnt_command(rows_q[i].mnt_cmd));
      mnt_is_mrw[i] = (rows_q[i].mnt_cmd.cmd == CMD_MRW);

      // The failing slot and every later one of that cycle, and every later cycle
      col_mark[i]    = alert_i.valid && col_live &&
                       ((col_age < alert_age_i) ||
                        ((col_age == alert_age_i) && (alert_i.slot <= 2'(SLOT_COL))));
      mnt_mark[i] = alert_i.valid && mnt_live && (mnt_age <= alert_age_i);

      wpe_hit = wpe_i && col_live && !col_is_rd[i] && (col_age == wpe_age_i);
      wpe_mark[i] = wpe_hit && (resends_q[i] != resend_t'(MaxResends));
      wpe_spent[i] = wpe_hit && (resends_q[i] == resend_t'(MaxResends));
    end

    // After a fatal error only refreshes are given back, nothing is replayed
    if (fatal_i) begin
      col_mark = keep_reads ? (col_mark & col_is_rd) : '0;
      wpe_mark = '0;
      mnt_mark = mnt_mark & mnt_is_ref;
    end
  end

  // Head retirement
  logic    retire;
  logic    head_done;
  logic    head_write;
  wr_tag_t head_entry;

  assign head_write = col_valid_q[head_q] && rows_q[head_q].col_tag.valid &&
                      rows_q[head_q].col_tag.write;
  assign head_entry = rows_q[head_q].col_tag.wr;
  assign head_done = col_settled[head_q] && !col_owed[head_q];
  assign retire = row_valid_q[head_q] &&
                  (!col_valid_q[head_q] || (col_settled[head_q] && !col_owed[head_q])) &&
                  (!mnt_valid_q[head_q] || (mnt_settled[head_q] && !mnt_owed[head_q]));

  // Dropped refreshes go back to the refresh manager, one per cycle
  logic [WIN_DEPTH-1:0] ref_owed;
  logic                 ref_back;
  ptr_t                 ref_ptr;

  assign ref_owed = row_valid_q & mnt_valid_q & mnt_owed & mnt_is_ref;
  assign ref_back = (ref_owed != '0);

  ilo_retry_search #(
      .WIDTH(WIN_DEPTH)
  ) u_ref_search (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (ref_owed),
      .start_i('0),
      .index_o(ref_ptr)
  );

  // Window update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q   <= 1'b0;
      fatal_hold_q <= '0;
      row_valid_q  <= '0;
      col_valid_q  <= '0;
      mnt_valid_q  <= '0;
      col_owed_q   <= '0;
      mnt_owed_q   <= '0;
      col_old_q    <= '0;
      mnt_old_q    <= '0;
      resends_q    <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      now_q        <= '0;
    end else begin
      now_q <= now_q + 1'b1;

      // The stack drops everything after an alert until the clearing write
      if (clear_now) dropping_q <= 1'b0;
      else if (alert_i.valid) dropping_q <= 1'b1;

      col_old_q  <= col_settled & col_valid_q;
      mnt_old_q  <= mnt_settled & mnt_valid_q;
      col_owed_q <= col_owed | col_mark | wpe_mark;
      mnt_owed_q <= mnt_owed | mnt_mark;
      for (int unsigned i = 0; i < WIN_DEPTH; i++) begin
        if (wpe_mark[i]) resends_q[i] <= resends_q[i] + 1'b1;
      end

      // A fatal error drops every owed write and mode-register write, and
      // the owed reads once the hold has run out
      if (fatal_now_i) fatal_hold_q <= hold_t'(FatalHold);
      else if (fatal_hold_q != '0) fatal_hold_q <= fatal_hold_q - 1'b1;
      if (fatal_now_i || fatal_i) begin
        col_owed_q <= keep_reads ? ((col_owed | col_mark) & col_is_rd) : '0;
        mnt_owed_q <= (mnt_owed | mnt_mark) & mnt_is_ref;
      end

      // A replay on the PHY takes the stamp of this cycle, and is owed
      // again if the stack is still dropping
      if (replayed_col_i) begin
        col_owed_q[replayed_ptr_i] <= insert_owed && !fatal_i &&
                                      (!fatal_now_i || col_is_rd[replayed_ptr_i]);
      end
      if (replayed_mnt_i) begin
        mnt_owed_q[replayed_ptr_i] <= insert_owed && !fatal_i &&
                                      (!fatal_now_i || mnt_is_ref[replayed_ptr_i]);
      end

      if (ref_back) begin
        mnt_valid_q[ref_ptr] <= 1'b0;
        mnt_owed_q[ref_ptr]  <= 1'b0;
      end

      if (retire) begin
        row_valid_q[head_q] <= 1'b0;
        col_valid_q[head_q] <= 1'b0;
        mnt_valid_q[head_q] <= 1'b0;
        head_q              <= ptr_next(head_q);
      end
      if (insert) begin
        row_valid_q[tail_q] <= 1'b1;
        col_valid_q[tail_q] <= ins_col;
        mnt_valid_q[tail_q] <= ins_mnt;
        col_owed_q[tail_q] <= ins_col && insert_owed &&
                              (!fatal_any || (keep_reads && (col_cmd_i.cmd == CMD_RD)));
        mnt_owed_q[tail_q] <= ins_mnt && insert_owed && (!fatal_any || is_refresh(mnt_cmd_i));
        col_old_q[tail_q] <= 1'b0;
        mnt_old_q[tail_q] <= 1'b0;
        resends_q[tail_q] <= '0;
        tail_q <= ptr_next(tail_q);
      end
      if (insert && !retire) count_q <= count_q + 1'b1;
      else if (retire && !insert) count_q <= count_q - 1'b1;
    end
  end

  // Room and empty are registered from the count of the next cycle, because
  // both leave the engine as ports and room blocks the column picker
  logic room_q;
  logic room_next;
  logic empty_q;
  logic empty_next;

  always_comb begin
    room_next  = (count_q < count_t'(WIN_DEPTH - Reserve));
    empty_next = (count_q == '0);
    if (insert && !retire) begin
      room_next  = (count_q < count_t'(WIN_DEPTH - Reserve - 1));
      empty_next = 1'b0;
    end else if (retire && !insert) begin
      room_next  = (count_q <= count_t'(WIN_DEPTH - Reserve));
      empty_next = (count_q == count_t'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q  <= 1'b1;
      empty_q <= 1'b1;
    end else begin
      room_q  <= room_next;
      empty_q <= empty_next;
    end
  end

  // Row payload is read only while its valid bits are set
  always_ff @(posedge clk_i) begin
    if (insert) begin
      rows_q[tail_q].col_stamp <= now_q;
      rows_q[tail_q].col_cmd   <= col_part(col_cmd_i);
      rows_q[tail_q].col_row   <= col_row_i;
      rows_q[tail_q].col_tag   <= col_issue_i;
      rows_q[tail_q].mnt_stamp <= now_q;
      rows_q[tail_q].mnt_cmd   <= mnt_part(mnt_cmd_i);
    end
    if (replayed_col_i) rows_q[replayed_ptr_i].col_stamp <= now_q;
    if (replayed_mnt_i) rows_q[replayed_ptr_i].mnt_stamp <= now_q;
  end

  // Read with no data: dropped if its row is owed, else a link failure
  logic [WIN_DEPTH-1:0] query_hit;

  for (genvar i = 0; i < WIN_DEPTH; i++) begin : g_query
    assign query_hit[i] = row_valid_q[i] && col_valid_q[i] && col_is_rd[i] &&
                          (col_owed[i] || col_mark[i]) &&
                          (rows_q[i].col_tag.rd.entry == owed_query_i);
  end

  logic owed_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owed_hit_q <= 1'b0;
    else owed_hit_q <= (query_hit != '0);
  end

  // Confirmation of the write in the retiring row, refreshes given back
  wr_confirm_t                 confirm_q;
  phy_cmd_t                    back_q;
  logic        [NUM_BANKS-1:0] cancel_q;
  logic                        refab_cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirm_q      <= '0;
      back_q         <= '0;
      cancel_q       <= '0;
      refab_cancel_q <= 1'b0;
    end else begin
      // Every write entry is abandoned from the fatal alert on
      confirm_q.valid <= retire && head_write && !fatal_i && !fatal_now_i;
      confirm_q.entry <= head_entry;

      back_q          <= '0;
      cancel_q        <= '0;
      refab_cancel_q  <= 1'b0;
      if (ref_back) begin
        back_q       <= mnt_command(rows_q[ref_ptr].mnt_cmd);
        back_q.valid <= 1'b1;
        if (rows_q[ref_ptr].mnt_cmd.cmd == CMD_REFAB) refab_cancel_q <= 1'b1;
        else cancel_q[rows_q[ref_ptr].mnt_cmd.bank[BankIdxW-1:0]] <= 1'b1;
      end
    end
  end

  // Write of a write-parity error, for the event
  always_comb begin
    wpe_write_o = '0;
    for (int unsigned i = 0; i < WIN_DEPTH; i++) begin
      if (wpe_mark[i] || wpe_spent[i]) wpe_write_o = rows_q[i].col_tag.wr;
    end
  end

  assign rows_o = rows_q;
  assign row_valid_o = row_valid_q;
  assign col_valid_o = col_valid_q;
  assign col_owed_o = col_owed;
  assign replay_owed_o = row_valid_q & ((col_valid_q & col_owed) |
                                        (mnt_valid_q & mnt_owed & mnt_is_mrw));
  assign head_o = head_q;
  assign ref_back_o = ref_back;
  assign wpe_mark_o = (wpe_mark != '0);
  assign wpe_spent_o = (wpe_spent != '0);
  assign room_o = room_q;
  assign empty_o = empty_q;
  assign wr_confirm_o = confirm_q;
  assign owed_hit_o = owed_hit_q;
  assign owed_back_o = back_q;
  assign ref_cancel_o = cancel_q;
  assign refab_cancel_o = refab_cancel_q;

  // Window bookkeeping
  `ILO_ASSERT(win_no_overflow, insert |-> (count_q < count_t'(WIN_DEPTH)) || retire)
  `ILO_ASSERT(win_count_matches, count_q == count_t'($countones(row_valid_q)))
  `ILO_ASSERT(win_room_matches, room_q == (count_q < count_t'(WIN_DEPTH - Reserve)))
  `ILO_ASSERT(win_empty_matches, empty_q == (count_q == '0))
  `ILO_ASSERT(win_confirm_old_enough, confirm_q.valid |-> $past(head_done))
  `ILO_ASSERT(win_col_tag_aligned, col_issue_i.valid |-> col_cmd_i.valid)
  `ILO_ASSERT(win_col_fields_unused, col_cmd_i.valid |-> (col_cmd_i == col_command(col_part(
                                                                                   col_cmd_i))))
  `ILO_ASSERT(win_mnt_fields_unused, mnt_cmd_i.valid |-> (mnt_cmd_i == mnt_command(mnt_part(
                                                                                   mnt_cmd_i))))
  `ILO_ASSERT(win_parts_in_rows, ((col_valid_q | mnt_valid_q) & ~row_valid_q) == '0)

  // Owed entries never leave the window, and nothing is confirmed after a fatal error
  `ILO_ASSERT(win_owed_kept, retire |-> !col_owed[head_q] && !mnt_owed[head_q])
  `ILO_ASSERT(win_owed_in_rows, ((col_owed_q | mnt_owed_q) & ~row_valid_q) == '0)
  `ILO_ASSERT(win_no_confirm_when_fatal, fatal_i |-> !confirm_q.valid)
  `ILO_ASSERT(win_fatal_owes_reads, fatal_i |-> ((col_owed_q & ~col_is_rd) == '0))
  `ILO_ASSERT(win_fatal_hold_ends, fatal_i && !keep_reads |=> (col_owed_q == '0))

  // Replayed commands match the window
  `ILO_ASSERT(
      replay_col_matches,
      replayed_col_i |-> col_cmd_i.valid && (col_cmd_i.cmd == rows_q[replayed_ptr_i].col_cmd.cmd) && (col_cmd_i.bank == rows_q[replayed_ptr_i].col_cmd.bank) && (col_issue_i == rows_q[replayed_ptr_i].col_tag))
  `ILO_ASSERT(replay_mnt_matches, replayed_mnt_i |-> mnt_cmd_i.valid && (mnt_cmd_i.cmd == CMD_MRW))
  `ILO_ASSERT_ONEHOT0(wpe_one_row, wpe_mark | wpe_spent)
  `ILO_ASSERT_KNOWN(wr_confirm_known, confirm_q.valid)
  `ILO_COVER(cover_wpe_spent, wpe_spent != '0)

endmodule
