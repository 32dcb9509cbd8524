// PHY sequencer. After reset it starts the PHY, waits the settle time and
// brings every pseudo-channel to a known state with the clearing write, a
// precharge-all, a refresh catch-up and the mode-register table, and then
// measures the PHY read delay with one read of our own per pseudo-channel.
// Later it runs software mode-register writes and retraining: we let reads
// drain, hold every issue stage through the training handshake and then
// measure the delay again. Each pseudo-channel steps
// through its own commands, which its issue stage grants when legal, and the
// global state waits for the slowest. An alert sends a pseudo-channel back
// through a precharge-all to the step its dropped commands began.
`include "ilo_assert.svh"

module ilo_phy_seq
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_PC     = 2,
    localparam int unsigned SETTLE_W   = 16,
    localparam int unsigned RD_DELAY_W = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration, of which only rl, phy_rd_delay, t_refi and ref_postpone are used
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_cfg_t                timing_i,
    input sched_cfg_t                 sched_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input mr_table_t                  mr_table_i,
    input logic        [SETTLE_W-1:0] settle_cycles_i,

    // Software requests and results
    input  logic                      mrw_req_i,
    input  mr_addr_t                  mrw_addr_i,
    input  mr_data_t                  mrw_data_i,
    input  logic     [    NUM_PC-1:0] mrw_pc_mask_i,
    output logic                      mrw_done_o,
    input  logic                      train_req_i,
    output logic                      train_done_o,
    output logic                      train_timeout_o,
    output logic                      align_fail_o,
    output logic                      seq_timeout_o,
    output logic                      rd_delay_valid_o,
    output logic     [RD_DELAY_W-1:0] rd_delay_o,
    output logic                      init_done_o,
    output logic     [    NUM_PC-1:0] pc_cleared_o,
    output logic     [    NUM_PC-1:0] pc_refresh_on_o,
    output logic                      busy_o,
    output logic                      train_busy_o,

    // Issue stage of each pseudo-channel
    output phy_cmd_t [NUM_PC-1:0] seq_cmd_o,
    output logic     [NUM_PC-1:0] seq_valid_o,
    input  logic     [NUM_PC-1:0] seq_gnt_i,
    output logic     [NUM_PC-1:0] seq_busy_o,
    output logic     [NUM_PC-1:0] ref_hold_o,
    output logic     [NUM_PC-1:0] issue_hold_o,
    input  logic     [NUM_PC-1:0] ref_owed_i,
    input  logic     [NUM_PC-1:0] rd_data_valid_i,

    // Commands on the PHY and alerts of each pseudo-channel
    /* verilator lint_off UNUSEDSIGNAL */
    input phy_cmd_slots_t [NUM_PC-1:0] phy_cmd_i,
    input phy_alert_t     [NUM_PC-1:0] phy_alert_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // PHY control
    output logic phy_init_start_o,
    input  logic phy_init_done_i,
    output logic phy_train_req_o,
    input  logic phy_train_ack_i
);

  localparam int unsigned WAIT_W = LAT_W + 1;
  localparam int unsigned POSTPONE_W = $bits(sched_cfg_i.ref_postpone);
  localparam int unsigned GRANT_WAIT_W = 14;
  localparam logic [WAIT_W-1:0] ALIGN_WINDOW = WAIT_W'(15);
  localparam int unsigned MAX_RD_DELAY = (1 << RD_DELAY_W) - 1;

  typedef enum logic [3:0] {
    SEQ_RESET,
    SEQ_PHY_INIT,
    SEQ_SETTLE,
    SEQ_INIT,
    SEQ_READY,
    SEQ_MRW,
    SEQ_TRAIN_CLOSE,
    SEQ_TRAIN_WAIT,
    SEQ_TRAIN_HOLD,
    SEQ_TRAIN_REQ,
    SEQ_ALIGN,
    SEQ_HALT
  } seq_state_e;

  // Command step of one pseudo-channel
  typedef enum logic [3:0] {
    STEP_DONE,
    STEP_CLEAR,
    STEP_PREA,
    STEP_REFAB,
    STEP_MR_TABLE,
    STEP_MR_SINGLE,
    STEP_ACT,
    STEP_RD,
    STEP_REOPEN,
    STEP_WAIT_DATA,
    STEP_CLOSE,
    STEP_REDO
  } step_e;

  typedef logic [GRANT_WAIT_W-1:0] grant_wait_t;

  function automatic phy_cmd_t make_cmd(cmd_e kind, mr_addr_t addr, mr_data_t data);
    phy_cmd_t cmd;
    cmd = '0;
    cmd.valid = 1'b1;
    cmd.cmd = kind;
    cmd.mr_addr = addr;
    cmd.mr_data = data;
    cmd.par = cmd_parity(cmd);
    return cmd;
  endfunction

  seq_state_e state_q;
  seq_state_e state_d;
  logic init_done_q;
  logic init_done_d;
  logic [SETTLE_W-1:0] settle_q;
  logic [SETTLE_W-1:0] settle_d;
  logic [REFI_W-1:0] refi_q;
  logic [REFI_W-1:0] refi_d;
  logic [POSTPONE_W-1:0] intervals_q;
  logic [POSTPONE_W-1:0] intervals_d;
  grant_wait_t rise_wait_q;
  grant_wait_t rise_wait_d;

  step_e step_q[NUM_PC];
  step_e step_d[NUM_PC];
  logic [POSTPONE_W-1:0] refs_left_q[NUM_PC];
  logic [POSTPONE_W-1:0] refs_left_d[NUM_PC];
  mr_addr_t mr_index_q[NUM_PC];
  mr_addr_t mr_index_d[NUM_PC];
  logic [WAIT_W-1:0] wait_q[NUM_PC];
  logic [WAIT_W-1:0] wait_d[NUM_PC];
  logic [RD_DELAY_W-1:0] delay_q[NUM_PC];
  logic [RD_DELAY_W-1:0] delay_d[NUM_PC];
  logic aligned_q[NUM_PC];
  logic aligned_d[NUM_PC];
  logic align_bad_q[NUM_PC];
  logic align_bad_d[NUM_PC];
  grant_wait_t grant_wait_q[NUM_PC];
  grant_wait_t grant_wait_d[NUM_PC];
  logic [WAIT_W-1:0] rd_due_q[NUM_PC];
  logic [WAIT_W-1:0] rd_due_d[NUM_PC];
  step_e resume_q[NUM_PC];
  step_e resume_d[NUM_PC];
  logic [NUM_PC-1:0] reclose_q;
  logic [NUM_PC-1:0] reclose_d;
  logic [NUM_PC-1:0] cleared_q;
  logic [NUM_PC-1:0] cleared_d;
  logic [NUM_PC-1:0] refresh_on_q;
  logic [NUM_PC-1:0] refresh_on_d;

  // Commands, held until granted or abandoned
  logic [NUM_PC-1:0] fire;
  logic [NUM_PC-1:0] pc_done;
  logic [NUM_PC-1:0] grant_expired;
  logic [NUM_PC-1:0] grant_last;
  logic grant_timeout;

  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      case (step_q[pc])
        STEP_CLEAR: seq_cmd_o[pc] = make_cmd(CMD_MRW, MR_CLEAR_ADDR, MR_CLEAR_DATA);
        STEP_PREA, STEP_CLOSE, STEP_REDO: seq_cmd_o[pc] = make_cmd(CMD_PREA, '0, '0);
        STEP_REFAB: seq_cmd_o[pc] = make_cmd(CMD_REFAB, '0, '0);
        STEP_MR_TABLE:
        seq_cmd_o[pc] = make_cmd(CMD_MRW, mr_index_q[pc], mr_table_i[mr_index_q[pc]]);
        STEP_MR_SINGLE: seq_cmd_o[pc] = make_cmd(CMD_MRW, mrw_addr_i, mrw_data_i);
        STEP_ACT: seq_cmd_o[pc] = make_cmd(CMD_ACT, '0, '0);
        STEP_RD: seq_cmd_o[pc] = make_cmd(CMD_RD, '0, '0);
        STEP_DONE, STEP_REOPEN, STEP_WAIT_DATA: seq_cmd_o[pc] = '0;
        default: seq_cmd_o[pc] = '0;
      endcase
      // A command is withdrawn in the last cycle of its wait rather than
      // offered, so that the time-out never depends on this cycle's grant,
      // which comes late from the issue stages
      grant_last[pc] = &grant_wait_q[pc];
      seq_valid_o[pc] = seq_cmd_o[pc].valid && !grant_last[pc];
      fire[pc] = seq_valid_o[pc] && seq_gnt_i[pc];
      pc_done[pc] = step_q[pc] == STEP_DONE;
      grant_expired[pc] = seq_cmd_o[pc].valid && grant_last[pc];
    end
  end

  assign grant_timeout = |grant_expired;

  // Reads on the PHY, and precharges that close the alignment bank
  logic [NUM_PC-1:0] rd_on_phy;
  logic [NUM_PC-1:0] rd_due;
  logic [NUM_PC-1:0] bank0_closed;
  logic [NUM_PC-1:0] any_cmd_on_phy;
  logic reads_idle;

  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      rd_on_phy[pc] = phy_cmd_i[pc][SLOT_COL].valid && (phy_cmd_i[pc][SLOT_COL].cmd == CMD_RD);
      rd_due[pc] = rd_on_phy[pc] || (rd_due_q[pc] != '0);
      bank0_closed[pc] = phy_cmd_i[pc][SLOT_PRE].valid &&
          ((phy_cmd_i[pc][SLOT_PRE].cmd == CMD_PREA) ||
           ((phy_cmd_i[pc][SLOT_PRE].cmd == CMD_PRE) && (phy_cmd_i[pc][SLOT_PRE].bank == '0)));
      any_cmd_on_phy[pc] = 1'b0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        any_cmd_on_phy[pc] = any_cmd_on_phy[pc] || phy_cmd_i[pc][s].valid;
      end
    end
  end

  assign reads_idle = !(|rd_due);

  // Training may be requested with the acknowledge low, no refresh owed and no read due
  logic rise_ok;
  logic [POSTPONE_W-1:0] train_budget;
  logic [REFI_W-1:0] first_interval;
  logic budget_spent;

  assign rise_ok = !phy_train_ack_i && !(|ref_owed_i) && reads_idle;

  // With one refresh of postponement a whole interval is too long. The stack
  // counts its intervals on its own phase, so a request of T_REFI plus the
  // cycles around it can take in two of its boundaries, and a bank it already
  // owed one refresh at the rise would then owe three. Half an interval leaves
  // room for the catch-up after the fall.
  assign train_budget = (sched_cfg_i.ref_postpone > POSTPONE_W'(32'd1)) ?
      sched_cfg_i.ref_postpone - 1'b1 : POSTPONE_W'(32'd1);
  assign first_interval = (sched_cfg_i.ref_postpone > POSTPONE_W'(32'd1)) ?
      timing_i.t_refi : timing_i.t_refi >> 1;
  assign budget_spent = refi_q <= REFI_W'(32'd1) && intervals_q <= POSTPONE_W'(32'd1);

  // Alignment result: every pseudo-channel saw one delay in range
  logic all_aligned;
  logic delays_agree;

  always_comb begin
    all_aligned  = 1'b1;
    delays_agree = 1'b1;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      all_aligned  = all_aligned && aligned_q[pc] && !align_bad_q[pc];
      delays_agree = delays_agree && delay_q[pc] == delay_q[0];
    end
  end

  // Per pseudo-channel steps
  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      step_d[pc] = step_q[pc];
      refs_left_d[pc] = refs_left_q[pc];
      resume_d[pc] = resume_q[pc];
      reclose_d[pc] = reclose_q[pc];
      cleared_d[pc] = cleared_q[pc];
      refresh_on_d[pc] = refresh_on_q[pc];
      mr_index_d[pc] = mr_index_q[pc];
      wait_d[pc] = wait_q[pc];
      delay_d[pc] = delay_q[pc];
      aligned_d[pc] = aligned_q[pc];
      align_bad_d[pc] = align_bad_q[pc];

      case (step_q[pc])
        STEP_CLEAR: begin
          if (fire[pc]) begin
            step_d[pc] = STEP_PREA;
            if (state_q == SEQ_INIT) cleared_d[pc] = 1'b1;
          end
        end
        STEP_PREA: begin
          if (fire[pc]) begin
            if (state_q == SEQ_INIT) begin
              step_d[pc] = STEP_REFAB;
            end else if (state_q == SEQ_MRW) begin
              step_d[pc] = STEP_MR_SINGLE;
            end else begin
              step_d[pc] = STEP_DONE;
            end
          end
        end
        STEP_REFAB: begin
          if (fire[pc]) begin
            if (refs_left_q[pc] == '0) begin
              step_d[pc] = STEP_MR_TABLE;
            end else begin
              refs_left_d[pc] = refs_left_q[pc] - 1'b1;
            end
          end
        end
        STEP_MR_TABLE: begin
          if (fire[pc]) begin
            mr_index_d[pc] = mr_index_q[pc] + 1'b1;
            if (mr_index_q[pc] == mr_addr_t'(NUM_MR - 1)) begin
              step_d[pc] = STEP_ACT;
            end
          end
        end
        STEP_MR_SINGLE: if (fire[pc]) step_d[pc] = STEP_DONE;
        STEP_ACT: if (fire[pc]) step_d[pc] = STEP_RD;

        // A refresh or a recovery may close the bank before our read, so we
        // withdraw the read for a cycle and open the bank again rather than
        // wait for a read that can never be legal
        STEP_RD: begin
          if (fire[pc]) begin
            step_d[pc] = STEP_WAIT_DATA;
            wait_d[pc] = '0;
          end else if (bank0_closed[pc]) begin
            step_d[pc] = STEP_REOPEN;
          end
        end
        STEP_REOPEN: step_d[pc] = STEP_ACT;

        // The count is zero in the cycle the read is on the PHY
        STEP_WAIT_DATA: begin
          wait_d[pc] = wait_q[pc] + 1'b1;
          if (rd_data_valid_i[pc]) begin
            step_d[pc] = STEP_CLOSE;
            delay_d[pc] = RD_DELAY_W'(wait_q[pc] - WAIT_W'(timing_i.rl));
            aligned_d[pc] = wait_q[pc] >= WAIT_W'(timing_i.rl) &&
                wait_q[pc] <= WAIT_W'(timing_i.rl) + WAIT_W'(MAX_RD_DELAY);
          end else if (wait_q[pc] == WAIT_W'(timing_i.rl) + ALIGN_WINDOW) begin
            step_d[pc] = STEP_CLOSE;
            aligned_d[pc] = 1'b0;
          end
        end
        // Refresh of this PC starts once its own initialization is done. Any
        // earlier, urgent refreshes with a postponement of 1 keep a bank busy
        // in nearly every cycle and the mode-register writes never find all
        // banks idle.
        STEP_CLOSE: begin
          if (fire[pc]) begin
            step_d[pc] = STEP_DONE;
            if (state_q == SEQ_INIT) refresh_on_d[pc] = 1'b1;
          end
        end
        STEP_REDO: if (fire[pc]) step_d[pc] = resume_q[pc];
        STEP_DONE: ;
        default:   ;
      endcase

      // An alert may have dropped the alignment read or stands for a retried one
      if (state_q inside {SEQ_INIT, SEQ_ALIGN} && phy_alert_i[pc].valid &&
          step_q[pc] inside {STEP_ACT, STEP_RD, STEP_REOPEN, STEP_WAIT_DATA}) begin
        align_bad_d[pc] = 1'b1;
      end

      // Redo after an alert. The stack may have dropped our last commands, the
      // recovery closes every bank and its replays may open some again, so we
      // precharge all once the recovery is over and go back to where the
      // dropped commands began. Dropped mode-register writes and reads are in
      // the retry window and replayed there, and the issue stage grants us
      // nothing from the alert to the end of the recovery, so no fire meets
      // the alert.
      if (phy_alert_i[pc].valid && step_q[pc] == STEP_REFAB) begin
        step_d[pc] = STEP_REDO;
        resume_d[pc] = STEP_REFAB;
        refs_left_d[pc] = sched_cfg_i.ref_postpone;
      end
      if (phy_alert_i[pc].valid && step_q[pc] inside {STEP_MR_TABLE, STEP_MR_SINGLE}) begin
        step_d[pc]   = STEP_REDO;
        resume_d[pc] = step_q[pc];
      end
      if (phy_alert_i[pc].valid && step_q[pc] inside {STEP_ACT, STEP_RD, STEP_REOPEN}) begin
        step_d[pc]   = STEP_REDO;
        resume_d[pc] = STEP_ACT;
      end

      // An alert from the close of a training to its acknowledge may have
      // dropped that precharge-all, and the replays of its recovery may open
      // banks again, so the alignment then starts with a precharge-all too
      if (phy_alert_i[pc].valid &&
          state_q inside {SEQ_TRAIN_CLOSE, SEQ_TRAIN_WAIT, SEQ_TRAIN_HOLD, SEQ_TRAIN_REQ}) begin
        reclose_d[pc] = 1'b1;
      end

      // Phase starts
      if (state_q == SEQ_SETTLE && settle_q == '0) begin
        step_d[pc] = STEP_CLEAR;
        refs_left_d[pc] = sched_cfg_i.ref_postpone;
        mr_index_d[pc] = '0;
        aligned_d[pc] = 1'b0;
        align_bad_d[pc] = 1'b0;
      end
      if (state_q == SEQ_READY && mrw_req_i) begin
        step_d[pc] = mrw_pc_mask_i[pc] ? STEP_PREA : STEP_DONE;
      end else if (state_q == SEQ_READY && train_req_i) begin
        step_d[pc] = STEP_PREA;
        reclose_d[pc] = 1'b0;
      end
      if (state_q == SEQ_TRAIN_REQ && phy_train_ack_i) begin
        step_d[pc] = (reclose_q[pc] || phy_alert_i[pc].valid) ? STEP_REDO : STEP_ACT;
        resume_d[pc] = STEP_ACT;
        reclose_d[pc] = 1'b0;
        aligned_d[pc] = 1'b0;
        align_bad_d[pc] = 1'b0;
      end

      // A command that is never granted abandons the operation everywhere
      if (grant_timeout) begin
        step_d[pc] = STEP_DONE;
      end
    end
  end

  // Grant waits and reads still due
  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      grant_wait_d[pc] = (seq_valid_o[pc] && !seq_gnt_i[pc] && !grant_timeout) ?
          grant_wait_q[pc] + 1'b1 : '0;
      if (rd_on_phy[pc]) begin
        rd_due_d[pc] = WAIT_W'(timing_i.rl) + WAIT_W'(timing_i.phy_rd_delay) + 1'b1;
      end else if (rd_due_q[pc] != '0) begin
        rd_due_d[pc] = rd_due_q[pc] - 1'b1;
      end else begin
        rd_due_d[pc] = '0;
      end
    end
  end

  // Global sequence
  always_comb begin
    state_d = state_q;
    init_done_d = init_done_q;
    settle_d = settle_q;
    refi_d = refi_q;
    intervals_d = intervals_q;
    rise_wait_d = rise_wait_q;
    mrw_done_o = 1'b0;
    train_done_o = 1'b0;
    train_timeout_o = 1'b0;

    case (state_q)
      SEQ_RESET: state_d = SEQ_PHY_INIT;
      SEQ_PHY_INIT: begin
        if (phy_init_done_i) begin
          state_d  = SEQ_SETTLE;
          settle_d = settle_cycles_i;
        end
      end
      SEQ_SETTLE: begin
        if (settle_q == '0) begin
          state_d = SEQ_INIT;
        end else begin
          settle_d = settle_q - 1'b1;
        end
      end

      // Without its catch-up the stack cannot be trusted, so a stuck
      // initialization stops here and keeps the AXI ports closed
      SEQ_INIT: begin
        if (grant_timeout) begin
          state_d = SEQ_HALT;
        end else if (&pc_done) begin
          state_d = SEQ_READY;
          init_done_d = 1'b1;
        end
      end
      SEQ_READY: begin
        if (mrw_req_i) begin
          state_d = SEQ_MRW;
        end else if (train_req_i) begin
          state_d = SEQ_TRAIN_CLOSE;
        end
      end
      SEQ_MRW: begin
        if (grant_timeout || (&pc_done)) begin
          state_d = SEQ_READY;
          mrw_done_o = 1'b1;
        end
      end
      SEQ_TRAIN_CLOSE: begin
        if (grant_timeout) begin
          state_d = SEQ_READY;
          train_done_o = 1'b1;
        end else if (&pc_done) begin
          state_d = SEQ_TRAIN_WAIT;
          rise_wait_d = '0;
        end
      end

      // The PHY must have dropped its last acknowledge, and the issue stages
      // are held for a cycle before the request so that nothing granted
      // earlier is on the PHY with it
      SEQ_TRAIN_WAIT: begin
        if (rise_ok) begin
          state_d = SEQ_TRAIN_HOLD;
        end else if (&rise_wait_q) begin
          state_d = SEQ_READY;
          train_done_o = 1'b1;
          train_timeout_o = 1'b1;
        end
        rise_wait_d = rise_wait_q + 1'b1;
      end
      SEQ_TRAIN_HOLD: begin
        if (rise_ok) begin
          state_d = SEQ_TRAIN_REQ;
          refi_d = first_interval;
          intervals_d = train_budget;
        end else begin
          state_d = SEQ_TRAIN_WAIT;
        end
        rise_wait_d = (&rise_wait_q) ? rise_wait_q : rise_wait_q + 1'b1;
      end
      SEQ_TRAIN_REQ: begin
        if (phy_train_ack_i) begin
          state_d = SEQ_ALIGN;
        end else if (budget_spent) begin
          state_d = SEQ_READY;
          train_done_o = 1'b1;
          train_timeout_o = 1'b1;
        end else if (refi_q <= REFI_W'(32'd1)) begin
          refi_d = timing_i.t_refi;
          intervals_d = intervals_q - 1'b1;
        end else begin
          refi_d = refi_q - 1'b1;
        end
      end
      SEQ_ALIGN: begin
        if (grant_timeout || (&pc_done)) begin
          state_d = SEQ_READY;
          train_done_o = 1'b1;
        end
      end
      SEQ_HALT: ;
      default:  state_d = SEQ_RESET;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_RESET;
      init_done_q <= 1'b0;
      settle_q <= '0;
      refi_q <= '0;
      intervals_q <= '0;
      rise_wait_q <= '0;
    end else begin
      state_q <= state_d;
      init_done_q <= init_done_d;
      settle_q <= settle_d;
      refi_q <= refi_d;
      intervals_q <= intervals_d;
      rise_wait_q <= rise_wait_d;
    end
  end

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : gen_pc
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q[pc] <= STEP_DONE;
        refs_left_q[pc] <= '0;
        mr_index_q[pc] <= '0;
        wait_q[pc] <= '0;
        delay_q[pc] <= '0;
        aligned_q[pc] <= 1'b0;
        align_bad_q[pc] <= 1'b0;
        grant_wait_q[pc] <= '0;
        rd_due_q[pc] <= '0;
        resume_q[pc] <= STEP_DONE;
        reclose_q[pc] <= 1'b0;
        cleared_q[pc] <= 1'b0;
        refresh_on_q[pc] <= 1'b0;
      end else begin
        step_q[pc] <= step_d[pc];
        refs_left_q[pc] <= refs_left_d[pc];
        mr_index_q[pc] <= mr_index_d[pc];
        wait_q[pc] <= wait_d[pc];
        delay_q[pc] <= delay_d[pc];
        aligned_q[pc] <= aligned_d[pc];
        align_bad_q[pc] <= align_bad_d[pc];
        grant_wait_q[pc] <= grant_wait_d[pc];
        rd_due_q[pc] <= rd_due_d[pc];
        resume_q[pc] <= resume_d[pc];
        reclose_q[pc] <= reclose_d[pc];
        cleared_q[pc] <= cleared_d[pc];
        refresh_on_q[pc] <= refresh_on_d[pc];
      end
    end
  end

  // Outputs
  logic align_end;
  logic training;

  // Initialization ends with an alignment too, unless it was abandoned
  assign align_end = state_q inside {SEQ_INIT, SEQ_ALIGN} && (&pc_done) && !grant_timeout;
  assign align_fail_o = (align_end && !(all_aligned && delays_agree)) ||
      (state_q == SEQ_ALIGN && grant_timeout);
  assign rd_delay_valid_o = align_end && all_aligned && delays_agree;
  assign rd_delay_o = delay_q[0];
  assign seq_timeout_o = grant_timeout;
  assign init_done_o = init_done_q;
  assign pc_cleared_o = cleared_q;
  assign pc_refresh_on_o = refresh_on_q;
  assign busy_o = state_q != SEQ_READY;
  assign train_busy_o = state_q inside {SEQ_TRAIN_CLOSE, SEQ_TRAIN_WAIT, SEQ_TRAIN_HOLD,
                                        SEQ_TRAIN_REQ, SEQ_ALIGN};
  assign phy_init_start_o = state_q == SEQ_PHY_INIT;
  assign phy_train_req_o = state_q == SEQ_TRAIN_REQ;

  // Refresh pays its debt before the request, and nothing issues around it
  assign training = state_q inside {SEQ_TRAIN_WAIT, SEQ_TRAIN_HOLD, SEQ_TRAIN_REQ};
  assign seq_busy_o = {NUM_PC{busy_o}};
  assign ref_hold_o = {NUM_PC{busy_o && !training}};
  assign issue_hold_o = {NUM_PC{state_q inside {SEQ_TRAIN_HOLD, SEQ_TRAIN_REQ}}};

  // Command handshake with the issue stages. Only a time-out, a closed
  // alignment bank or an alert withdraws a command.
  logic [NUM_PC-1:0] may_withdraw;
  logic [NUM_PC-1:0] waiting;

  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      may_withdraw[pc] = grant_timeout || bank0_closed[pc] || (&grant_wait_d[pc]) ||
          phy_alert_i[pc].valid;
    end
  end
  assign waiting = seq_valid_o & ~seq_gnt_i & ~may_withdraw;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : gen_check
    `ILO_ASSERT(seq_cmd_held, waiting[pc] |=> seq_valid_o[pc] && $stable(seq_cmd_o[pc]))
    `ILO_ASSERT(grant_needs_request, seq_gnt_i[pc] |-> seq_valid_o[pc])
    `ILO_ASSERT(seq_cmd_parity, seq_valid_o[pc] |-> seq_cmd_o[pc].par == cmd_parity(seq_cmd_o[pc]))
    `ILO_ASSERT(seq_cmd_known, !$isunknown(seq_valid_o[pc]) && (!seq_valid_o[pc] || !$isunknown(
                seq_cmd_o[pc])))
    `ILO_ASSERT(no_grant_in_hold, issue_hold_o[pc] |-> !seq_gnt_i[pc])
    `ILO_ASSERT(cleared_stays, pc_cleared_o[pc] |=> pc_cleared_o[pc])
    `ILO_ASSERT(refresh_on_stays, pc_refresh_on_o[pc] |=> pc_refresh_on_o[pc])
    `ILO_ASSERT(refresh_after_clear, pc_refresh_on_o[pc] |-> pc_cleared_o[pc])
    `ILO_ASSERT(redo_resumes,
                step_q[pc] == STEP_REDO |->
                resume_q[pc] inside {STEP_REFAB, STEP_MR_TABLE, STEP_MR_SINGLE, STEP_ACT})
  end

  // Bus ownership and PHY handshakes
  `ILO_ASSERT(commands_only_while_busy, |seq_valid_o |-> busy_o)
  `ILO_ASSERT(no_command_while_training, phy_train_req_o |-> !(|seq_valid_o))
  `ILO_ASSERT(phy_quiet_while_request, phy_train_req_o |-> !(|any_cmd_on_phy))
  `ILO_ASSERT(phy_quiet_after_request, $fell(phy_train_req_o) |-> !(|any_cmd_on_phy))
  `ILO_ASSERT(request_after_ack_low, $rose(phy_train_req_o) |-> !$past(phy_train_ack_i))
  `ILO_ASSERT(request_after_two_ack_low, $rose(phy_train_req_o) |-> !$past(phy_train_ack_i, 2))
  `ILO_ASSERT(request_without_reads, phy_train_req_o |-> reads_idle)
  `ILO_ASSERT(request_under_hold, phy_train_req_o |-> &issue_hold_o)
  `ILO_ASSERT(train_req_held,
              phy_train_req_o && !phy_train_ack_i && !train_timeout_o |=> phy_train_req_o)
  `ILO_ASSERT(train_req_drops_on_ack, phy_train_req_o && phy_train_ack_i |=> !phy_train_req_o)
  `ILO_ASSERT(init_start_held, phy_init_start_o && !phy_init_done_i |=> phy_init_start_o)
  `ILO_ASSERT(init_done_stays, init_done_o |=> init_done_o)
  `ILO_ASSERT(requests_after_init, mrw_req_i || train_req_i |-> init_done_o)
  `ILO_ASSERT(delay_written_on_success,
              rd_delay_valid_o |-> (train_done_o || (init_done_d && !init_done_q)) && !align_fail_o)
  `ILO_ASSERT(init_ends_aligned, init_done_d && !init_done_q |-> rd_delay_valid_o || align_fail_o)
  `ILO_ASSERT_KNOWN(phy_control_known, {phy_init_start_o, phy_train_req_o, init_done_o, busy_o})

  `ILO_COVER(init_finished, init_done_o && !$past(init_done_o))
  `ILO_COVER(train_timed_out, train_timeout_o)
  `ILO_COVER(alignment_written, rd_delay_valid_o)
  `ILO_COVER(alignment_reopened, state_q == SEQ_ALIGN && bank0_closed[0] && step_q[0] == STEP_RD)
  `ILO_COVER(request_retried, state_q == SEQ_TRAIN_HOLD && !rise_ok)
  `ILO_COVER(grant_timed_out, grant_timeout)
  `ILO_COVER(step_redone, step_q[0] == STEP_REDO && fire[0])
  `ILO_COVER(alignment_reclosed, state_q == SEQ_TRAIN_REQ && phy_train_ack_i && (|reclose_q))
  `ILO_COVER(refresh_on_before_init_done, pc_refresh_on_o[0] && !init_done_o)

endmodule
