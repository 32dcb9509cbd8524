// Random stimulus for the formal harnesses, which runs their properties as
// concurrent assertions in simulation
module ilo_fv_sim
  import ilo_pkg::*;
;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // FIFO
  logic       fifo_in_valid;
  logic [3:0] fifo_in_data;
  logic       fifo_out_ready;

  ilo_fifo_fv u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_in_valid),
      .in_data_i  (fifo_in_data),
      .out_ready_i(fifo_out_ready)
  );

  // Age matrix
  logic [3:0]      age_alloc;
  logic [3:0]      age_free;
  logic [1:0][3:0] age_cand;

  ilo_age_fv u_age (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .alloc_i(age_alloc),
      .free_i (age_free),
      .cand_i (age_cand)
  );

  // Round-robin arbiter
  logic [3:0] rr_req;
  logic       rr_accept;

  ilo_rr_fv u_rr (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .req_i   (rr_req),
      .accept_i(rr_accept)
  );

  // Reorder buffer
  logic       rob_watch;
  logic       rob_fatal;
  logic       rob_alloc_valid;
  logic       rob_alloc_id;
  logic [7:0] rob_alloc_beats;
  logic       rob_alloc_last;
  logic       rob_pick;
  logic       rob_fill_valid;
  logic       rob_fill_slot;
  logic       rob_fill_poison;
  logic       rob_r_ready;

  ilo_rob_fv u_rob (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .watch_id_i   (rob_watch),
      .fatal_i      (rob_fatal),
      .alloc_valid_i(rob_alloc_valid),
      .alloc_id_i   (rob_alloc_id),
      .alloc_beats_i(rob_alloc_beats),
      .alloc_last_i (rob_alloc_last),
      .pick_i       (rob_pick),
      .fill_valid_i (rob_fill_valid),
      .fill_slot_i  (rob_fill_slot),
      .fill_poison_i(rob_fill_poison),
      .r_ready_i    (rob_r_ready)
  );

  // Hazard chains
  line_addr_t haz_line;
  logic       haz_rd_alloc;
  rd_tag_t    haz_rd_idx;
  logic       haz_rd_tail;
  logic       haz_wr_alloc;
  wr_tag_t    haz_wr_idx;
  logic       haz_rd_retire;
  rd_tag_t    haz_rd_retire_idx;
  logic       haz_wr_retire;
  wr_tag_t    haz_wr_retire_idx;
  logic       haz_wr_cancel;
  wr_tag_t    haz_wr_cancel_idx;
  rd_tag_t    haz_rd_lookup;
  wr_tag_t    haz_wr_lookup;

  ilo_hazard_fv u_hazard (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .line_i         (haz_line),
      .rd_alloc_i     (haz_rd_alloc),
      .rd_idx_i       (haz_rd_idx),
      .rd_tail_i      (haz_rd_tail),
      .wr_alloc_i     (haz_wr_alloc),
      .wr_idx_i       (haz_wr_idx),
      .rd_retire_i    (haz_rd_retire),
      .rd_retire_idx_i(haz_rd_retire_idx),
      .wr_retire_i    (haz_wr_retire),
      .wr_retire_idx_i(haz_wr_retire_idx),
      .wr_cancel_i    (haz_wr_cancel),
      .wr_cancel_idx_i(haz_wr_cancel_idx),
      .rd_lookup_i    (haz_rd_lookup),
      .wr_lookup_i    (haz_wr_lookup)
  );

  // Refresh manager
  localparam int unsigned RefBanks = BANKS_PER_SID;

  logic [BANK_W-1:0]   ref_watch;
  logic [3:0]          ref_postpone;
  logic [9:0]          ref_phase;
  logic                ref_all_bank;
  logic                ref_init_done;
  logic                ref_hold;
  logic                ref_ref_hold;
  logic                ref_alert;
  logic                ref_prea;
  logic                ref_replay_end;
  logic [RefBanks-1:0] ref_bank_pending;
  logic [RefBanks-1:0] ref_bank_ready;
  logic [RefBanks-1:0] ref_pre_legal;
  logic [RefBanks-1:0] ref_refpb_legal;
  logic                ref_prea_legal;
  logic                ref_refab_legal;
  logic                ref_pre_gnt;
  logic                ref_gnt;
  logic                ref_other_pre;
  logic [BANK_W-1:0]   ref_other_pre_bank;
  logic                ref_other_act;
  logic [BANK_W-1:0]   ref_other_act_bank;
  logic                ref_other_mrw;
  logic                ref_back;

  ilo_refresh_fv u_refresh (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .watch_bank_i    (ref_watch),
      .postpone_i      (ref_postpone),
      .phase_i         (ref_phase),
      .all_bank_i      (ref_all_bank),
      .init_done_i     (ref_init_done),
      .hold_i          (ref_hold),
      .ref_hold_i      (ref_ref_hold),
      .alert_i         (ref_alert),
      .prea_i          (ref_prea),
      .replay_end_i    (ref_replay_end),
      .bank_pending_i  (ref_bank_pending),
      .bank_ready_i    (ref_bank_ready),
      .pre_legal_i     (ref_pre_legal),
      .refpb_legal_i   (ref_refpb_legal),
      .prea_legal_i    (ref_prea_legal),
      .refab_legal_i   (ref_refab_legal),
      .ref_pre_gnt_i   (ref_pre_gnt),
      .ref_gnt_i       (ref_gnt),
      .other_pre_i     (ref_other_pre),
      .other_pre_bank_i(ref_other_pre_bank),
      .other_act_i     (ref_other_act),
      .other_act_bank_i(ref_other_act_bank),
      .other_mrw_i     (ref_other_mrw),
      .back_i          (ref_back)
  );

  // Retry engine, with a reset of its own as well
  logic       rty_rst_n;
  logic       rty_pick_valid;
  logic [1:0] rty_pick_kind;
  logic       rty_pick_bank;
  logic       rty_pick_row;
  logic       rty_pick_write;
  logic       rty_fail;
  logic [1:0] rty_fail_slot;
  logic       rty_watch_first;
  logic       rty_watch_second;

  ilo_retry_fv u_retry (
      .clk_i         (clk),
      .rst_ni        (rst_n && rty_rst_n),
      .pick_valid_i  (rty_pick_valid),
      .pick_kind_i   (rty_pick_kind),
      .pick_bank_i   (rty_pick_bank),
      .pick_row_i    (rty_pick_row),
      .pick_write_i  (rty_pick_write),
      .fail_i        (rty_fail),
      .fail_slot_i   (rty_fail_slot),
      .watch_first_i (rty_watch_first),
      .watch_second_i(rty_watch_second)
  );

  // Inputs change after the rising edge, within the assumptions
  task automatic drive();
    logic [3:0] live;
    int unsigned slot;
    fifo_in_valid  = 1'($urandom);
    fifo_in_data   = 4'($urandom);
    fifo_out_ready = 1'($urandom);

    live = u_age.live_q;
    age_alloc = '0;
    slot = $urandom % 4;
    if (!live[slot] && ($urandom % 3 != 0)) age_alloc[slot] = 1'b1;
    age_free = live & 4'($urandom) & 4'($urandom);
    age_cand[0] = live & 4'($urandom);
    age_cand[1] = live & 4'($urandom);

    rr_req    = 4'($urandom) | 4'($urandom);
    rr_accept = ($urandom % 4 != 0);

    drive_rob();
    drive_hazard();
    drive_refresh();
    drive_retry();
  endtask

  // Reorder buffer: visits of up to four beats, a rare fatal error
  task automatic drive_rob();
    rob_alloc_valid = u_rob.alloc_ready && ($urandom % 2 == 0);
    rob_alloc_id    = 1'($urandom);
    rob_alloc_beats = 8'($urandom % 4);
    rob_alloc_last  = 1'($urandom);
    rob_pick        = ($urandom % 4 == 0);
    rob_fill_slot   = 1'($urandom);
    rob_fill_valid  = (u_rob.open_q[rob_fill_slot] || rob_fatal) && ($urandom % 3 == 0);
    rob_fill_poison = ($urandom % 8 == 0) && u_rob.class_q[rob_fill_slot] != u_rob.CLASS_TRACKED;
    rob_r_ready     = ($urandom % 4 != 0);
    if (!u_rob.fatal_q) rob_fatal = ($urandom % 4000 == 0);
  endtask

  // Hazard chains: two lines, retirements of released entries only
  task automatic drive_hazard();
    int unsigned kind;
    logic [3:0] free;
    haz_line = line_addr_t'($urandom % 2);
    kind = $urandom % 4;
    haz_rd_idx = rd_tag_t'($urandom % 2);
    haz_wr_idx = wr_tag_t'($urandom % 2);
    free = ~u_hazard.valid_q;
    haz_rd_alloc = 1'b0;
    haz_wr_alloc = 1'b0;
    haz_rd_tail = 1'b0;
    if (kind == 1 && free[haz_rd_idx[0]]) begin
      haz_rd_alloc = 1'b1;
      haz_rd_tail  = 1'b1;
    end
    if (kind == 2 && free[2+haz_wr_idx[0]]) haz_wr_alloc = 1'b1;
    if (kind == 3 && free[2+haz_wr_idx[0]] && free[haz_rd_idx[0]]) begin
      haz_rd_alloc = 1'b1;
      haz_wr_alloc = 1'b1;
    end
    haz_rd_retire_idx = rd_tag_t'($urandom % 2);
    haz_wr_retire_idx = wr_tag_t'($urandom % 2);
    haz_wr_cancel_idx = wr_tag_t'($urandom % 2);
    haz_rd_retire = ($urandom % 3 == 0) && haz_free_to_retire(32'(haz_rd_retire_idx));
    haz_wr_retire = ($urandom % 3 == 0) && haz_free_to_retire(2 + 32'(haz_wr_retire_idx))
                    && !u_hazard.merging_q[2+haz_wr_retire_idx[0]];
    haz_wr_cancel = ($urandom % 5 == 0) && haz_free_to_retire(2 + 32'(haz_wr_cancel_idx))
                    && (!u_hazard.merging_q[2+haz_wr_cancel_idx[0]]
                        || (haz_rd_retire && u_hazard.merge_q[2+haz_wr_cancel_idx[0]]
                                             == 2'(haz_rd_retire_idx)))
                    && !(haz_wr_retire && haz_wr_retire_idx == haz_wr_cancel_idx);
    haz_rd_lookup = rd_tag_t'($urandom % 2);
    haz_wr_lookup = wr_tag_t'($urandom % 2);
  endtask

  function automatic logic haz_free_to_retire(int unsigned entry);
    return u_hazard.valid_q[entry] && !u_hazard.wait_q[entry] && !u_hazard.blocked[entry];
  endfunction

  // Refresh manager: legality, grants and recoveries within the bounds. Half
  // the runs between resets use all-bank mode.
  task automatic drive_refresh();
    logic [RefBanks-1:0] open;
    open = u_refresh.open_q;
    ref_watch      = BANK_W'($urandom % RefBanks);
    ref_postpone   = 4'(1 + $urandom % 8);
    ref_phase      = 10'($urandom);
    ref_all_bank   = 1'($urandom);
    ref_init_done  = rst_n && ($urandom % 50 != 0 || u_refresh.init_q);
    ref_hold       = ($urandom % 8 == 0);
    ref_ref_hold   = ($urandom % 16 == 0) && ref_lock_allowed();
    ref_alert      = !u_refresh.block_q && u_refresh.gap_q >= 7'd64 && ($urandom % 100 == 0);
    ref_prea       = u_refresh.block_q && (u_refresh.block_run_q >= 3'd1 || $urandom % 3 == 0);
    ref_replay_end = u_refresh.replay_q && (u_refresh.replay_run_q >= 4'd2 || $urandom % 4 == 0);
    ref_bank_pending = RefBanks'($urandom);
    ref_bank_ready   = (RefBanks'($urandom) | u_refresh.ready_due) & ~open;
    ref_pre_legal    = (RefBanks'($urandom) | u_refresh.pre_due) & open;
    ref_refpb_legal  = RefBanks'($urandom) & ~open;
    ref_prea_legal   = ($urandom % 2 == 0) || (u_refresh.prea_run_q >= 2'd1 && open != '0);
    ref_refab_legal  = open == '0 && (($urandom % 2 == 0) || u_refresh.refab_run_q >= 2'd1);
    ref_other_pre_bank = BANK_W'($urandom % RefBanks);
    ref_other_pre      = !u_refresh.block_q && ($urandom % 4 == 0);
    ref_other_act_bank = BANK_W'($urandom % RefBanks);
    ref_other_mrw      = !u_refresh.block_q && ($urandom % 16 == 0);
    ref_back           = ($urandom % 2 == 0);
  endtask

  // A locked write holds refreshes only while no urgent refresh could wait
  // for it (ref_env_lock). The terms are registered state of the manager, so
  // they are settled when the inputs are driven.
  function automatic logic ref_lock_allowed();
    return (u_refresh.u_dut.urgent & u_refresh.u_dut.spare) == '0
           && !(u_refresh.u_dut.urgent_all && u_refresh.u_dut.spare_all)
           && !(u_refresh.u_dut.ref_urgent_q && u_refresh.u_dut.ref_spare_q);
  endfunction

  // Grants follow the requests of this cycle, after the inputs have settled,
  // the hold keeps back those that are not urgent, and activates keep out of
  // the granted commands
  always @(negedge clk) begin
    logic urgent_due;
    logic act_ok;
    logic [BANK_W-1:0] bank;
    urgent_due  = !u_refresh.block_q && !u_refresh.replay_q;
    ref_pre_gnt = u_refresh.ref_pre_valid && u_refresh.pre_legal_now
                  && !(ref_hold && !u_refresh.ref_pre_urgent)
                  && ($urandom % 3 == 0 || (urgent_due && u_refresh.ref_pre_urgent
                                            && u_refresh.pre_wait_q >= 2'd1));
    ref_gnt = u_refresh.ref_valid && u_refresh.ref_legal_now
              && !(ref_hold && !u_refresh.ref_urgent)
              && ($urandom % 3 == 0 || (urgent_due && u_refresh.ref_urgent
                                        && u_refresh.ref_wait_q >= 2'd1));
    bank   = ref_other_act_bank;
    act_ok = !u_refresh.block_q && !u_refresh.open_q[bank[3:0]]
             && (u_refresh.replay_q || !u_refresh.block_d2_q[bank[3:0]])
             && !(ref_gnt && (u_refresh.ref_cmd.cmd == CMD_REFAB || u_refresh.ref_cmd.bank == bank))
             && !(ref_pre_gnt && (u_refresh.ref_pre.cmd == CMD_PREA || u_refresh.ref_pre.bank == bank))
             && !(ref_other_pre && ref_other_pre_bank == bank);
    ref_other_act = act_ok && ($urandom % (u_refresh.replay_q ? 2 : 4) == 0);
  end

  // Retry engine: picker traffic and rare command failures. The first
  // followed command fails now and then on its first time on the PHY, and a
  // clearing write sometimes fails while it is owed, so that its replay is
  // checked often. The harness alone is reset every 400 cycles or so, because
  // it follows only two commands after each reset.
  task automatic drive_retry();
    rty_pick_valid   = ($urandom % 4 != 0);
    rty_pick_kind    = 2'($urandom % 3);
    rty_pick_bank    = 1'($urandom);
    rty_pick_row     = 1'($urandom);
    rty_pick_write   = 1'($urandom);
    rty_fail_slot    = 2'($urandom);
    rty_fail         = ($urandom % 60 == 0) && u_retry.slots_q[rty_fail_slot].valid;
    if (u_retry.col_first && !u_retry.seen_q[0] && ($urandom % 2 == 0)) begin
      rty_fail_slot = 2'(SLOT_COL);
      rty_fail      = 1'b1;
    end
    if (u_retry.first_owed_q && u_retry.slots_q[SLOT_MNT].valid
        && ilo_retry_pkg::is_clear(u_retry.slots_q[SLOT_MNT]) && ($urandom % 4 == 0)) begin
      rty_fail_slot = 2'(SLOT_MNT);
      rty_fail      = 1'b1;
    end
    rty_watch_first  = ($urandom % 8 == 0);
    rty_watch_second = ($urandom % 4 == 0);
    rty_rst_n        = ($urandom % 400 != 0);
  endtask

  // Replays of the first followed command, for the summary line, counted
  // once the inputs of the cycle have settled
  int unsigned rty_replays = 0;

  always @(negedge clk) begin
    if (u_retry.first_owed_q && u_retry.col_first && u_retry.executed[SLOT_COL]) rty_replays++;
  end

  // Cycles of locked-write hold, and those in which the manager kept a
  // non-urgent refresh back for it
  int unsigned ref_holds = 0;
  int unsigned ref_held = 0;

  always @(negedge clk) begin
    if (rst_n && ref_ref_hold) begin
      ref_holds++;
      if (u_refresh.u_dut.ref_valid_q && !u_refresh.u_dut.ref_gnt_q && !u_refresh.block_q
          && !ref_hold && !u_refresh.ref_valid) ref_held++;
    end
  end

  initial begin
    int unsigned seed;
    ref_other_act = 1'b0;
    rob_fatal = 1'b0;
    ref_pre_gnt = 1'b0;
    ref_gnt = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    drive();
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #0.5;
      drive();
      // A reset in mid-run now and then
      if ($urandom % 5000 == 0) begin
        rst_n = 1'b0;
        rob_fatal = 1'b0;
        #0.1;
        drive();
        @(posedge clk);
        #0.5;
        rst_n = 1'b1;
      end
    end
    $display("refresh: %0d cycles of locked-write hold, %0d with a refresh held back",
             ref_holds, ref_held);
    $display("retry: %0d replays of a followed command checked", rty_replays);
    $display("PASS ilo_fv_sim %0d cycles", Cycles);
    $finish;
  end

endmodule
