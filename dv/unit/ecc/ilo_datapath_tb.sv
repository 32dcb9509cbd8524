// Write and read data paths in a loop through a small stack model
module ilo_datapath_tb;

  import ilo_pkg::*;
  import ilo_gf_pkg::POISON_CHECK;

  localparam int unsigned NumLines = 12;
  localparam int unsigned NumEntries = 16;
  localparam int unsigned NumWorkers = 8;
  localparam int unsigned OpsPerSet = 300;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Beats = 16;
  localparam int unsigned Pins = RS_N;

  typedef enum int unsigned {
    INJ_NONE,
    INJ_ONE_SYMBOL,
    INJ_TWO_SYMBOLS,
    INJ_PARITY,
    INJ_MISSING,
    INJ_DEAD_PIN,
    INJ_DEAD_PIN_CELL
  } inject_e;

  // Own GF(2^8) and code checks, independent of the RTL
  function automatic symbol_t tb_mul(symbol_t a, symbol_t b);
    symbol_t result = '0;
    symbol_t x = a;
    for (int unsigned i = 0; i < 8; i++) begin
      if (b[i]) result ^= x;
      x = x[7] ? ((x << 1) ^ 8'h1d) : (x << 1);
    end
    return result;
  endfunction

  function automatic symbol_t tb_symbol(line_data_t data, check_t check, int unsigned cw,
                                        int unsigned i);
    return (i < RS_K) ? data[8*(RS_K*cw+i)+:8] : check[8*(RS_CHECK*cw+i-RS_K)+:8];
  endfunction

  function automatic bit tb_is_codeword(line_data_t data, check_t check);
    for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
      symbol_t root = 8'h01;
      for (int unsigned j = 0; j < RS_CHECK; j++) begin
        symbol_t acc = '0;
        for (int unsigned i = 0; i < RS_N; i++)
        acc = tb_mul(acc, root) ^ tb_symbol(data, check, cw, i);
        if (acc != '0) return 1'b0;
        root = tb_mul(root, 8'h02);
      end
    end
    return 1'b1;
  endfunction

  // Beat group g is beats 4g..4g+3: pin p carries symbol bit (beat mod 8)
  function automatic beat_par_t tb_parity(line_data_t data, check_t check);
    beat_par_t par = '0;
    for (int unsigned beat = 0; beat < Beats; beat++) begin
      for (int unsigned pin = 0; pin < Pins; pin++) begin
        symbol_t sym = tb_symbol(data, check, beat / 8, pin);
        par[beat/4] ^= sym[beat%8];
      end
    end
    return par;
  endfunction

  // Parity of what the stack receives with a pin stuck at its level
  function automatic beat_par_t tb_parity_stuck(line_data_t data, check_t check, dead_pin_t mark);
    beat_par_t par = '0;
    for (int unsigned beat = 0; beat < Beats; beat++) begin
      for (int unsigned pin = 0; pin < Pins; pin++) begin
        symbol_t sym = tb_symbol(data, check, beat / 8, pin);
        bit      wire_bit = sym[beat%8];
        if (mark.valid && pin == 32'(mark.pin)) wire_bit = mark.level;
        par[beat/4] ^= wire_bit;
      end
    end
    return par;
  endfunction

  // DUT
  logic clk;
  logic rst_n;
  timing_cfg_t timing;
  logic fill_valid;
  logic fill_ready;
  wr_tag_t fill_entry;
  line_data_t fill_data;
  line_strb_t fill_strb;
  col_issue_t col_now;
  col_issue_t col_issue;
  merge_data_t merge_data;
  dead_pin_t wr_dead_pin;
  logic phy_wpe;
  phy_data_t phy_wdata;
  merge_done_t merge_done;
  logic wr_pick_hold;
  phy_data_t phy_rdata;
  rob_wr_t rob_wr;
  rd_done_t rd_done;
  rd_event_t rd_event;
  pin_obs_t pin_obs;
  dead_pin_t dead_pin;
  line_addr_t rd_done_line;

  // Lines of read entries, a fixed function so that events can be checked
  function automatic line_addr_t line_of(rd_tag_t entry);
    return line_addr_t'({8'hC3, entry});
  endfunction

  assign rd_done_line = line_of(rd_done.entry);

  ilo_wr_data u_wr (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fill_valid_i  (fill_valid),
      .fill_ready_o  (fill_ready),
      .fill_entry_i  (fill_entry),
      .fill_data_i   (fill_data),
      .fill_strb_i   (fill_strb),
      .col_issue_i   (col_issue),
      .timing_i      (timing),
      .merge_data_i  (merge_data),
      .dead_pin_i    (wr_dead_pin),
      .phy_wpe_i     (phy_wpe),
      .phy_wdata_o   (phy_wdata),
      .merge_done_o  (merge_done),
      .wr_pick_hold_o(wr_pick_hold)
  );

  ilo_rd_return u_rd (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .col_issue_i   (col_issue),
      .timing_i      (timing),
      .phy_rdata_i   (phy_rdata),
      .dead_pin_i    (dead_pin),
      .rob_wr_o      (rob_wr),
      .merge_data_o  (merge_data),
      .rd_done_o     (rd_done),
      .rd_done_line_i(rd_done_line),
      .rd_event_o    (rd_event),
      .pin_obs_o     (pin_obs),
      .owed_query_o  (),
      .owed_hit_i    (1'b0)
  );

  // Dead-pin mark unit, driven apart from the loop above
  dead_pin_cfg_t dp_cfg;
  pin_obs_t      dp_obs;
  dead_pin_t     dp_mark;
  dead_pin_t     dp_mark_next;
  logic          dp_event;

  ilo_dead_pin u_dead_pin (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (dp_cfg),
      .obs_i       (dp_obs),
      .dead_pin_o  (dp_mark),
      .mark_next_o (dp_mark_next),
      .mark_event_o(dp_event)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned errors;
  int unsigned cycle;

  // Dead pin of the link for the dead-pin reads, and whether it is marked
  int unsigned stuck_pin;
  bit          stuck_level;

  // Cycles that results wait for the alert horizon
  function automatic int unsigned hold_cycles();
    int unsigned due;
    due = 32'(timing.rl) + 32'(timing.phy_rd_delay);
    return (32'(timing.alert_lat) + 1 > due) ? 32'(timing.alert_lat) + 1 - due : 0;
  endfunction
  int unsigned held_writes;
  int unsigned replays_in_hold;
  int unsigned fast_results;
  int unsigned slow_results;
  int unsigned read_cycle[int unsigned];
  int unsigned stuck_writes;
  int unsigned stuck_parity_changes;
  int unsigned scrub_cancels;
  int unsigned scrub_write_backs;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Reference contents and the stack's cells
  line_data_t ref_data  [NumLines];
  bit         ref_poison[NumLines];
  line_data_t cell_data [NumLines];
  check_t     cell_check[NumLines];

  // Column requests from the workers, granted one per cycle like a picker
  typedef struct {
    int unsigned id;
    bit          write;
    bit          replay;
    rd_cmd_tag_t tag;
    wr_tag_t     entry;
    bit          poison;
    int unsigned line;
    inject_e     inject;
  } col_req_t;

  col_req_t    col_reqs[$];
  int unsigned granted[int unsigned];
  int unsigned next_req_id;

  typedef struct {
    bit          valid;
    bit          write;
    int unsigned line;
    inject_e     inject;
    bit          poison;
    line_data_t  expect_data;
  } issue_info_t;

  issue_info_t issue_now;
  issue_info_t issue_q;
  line_data_t write_expect[int unsigned];

  // Pending PHY events by cycle
  issue_info_t wdata_due[int unsigned];
  phy_data_t rdata_due[int unsigned];

  // Fill requests
  typedef struct {
    wr_tag_t    entry;
    line_data_t data;
    line_strb_t strb;
    int unsigned id;
  } fill_req_t;

  fill_req_t   fill_reqs[$];
  int unsigned fill_done[int unsigned];

  // Results seen at the outputs, by read entry and write entry
  typedef struct {
    rd_status_e  status;
    bit          rob_seen;
    rob_wr_t     rob;
    bit          merge_seen;
    merge_data_t merge;
    rd_event_t   event_bits;
    pin_obs_t    obs;
  } rd_result_t;

  // What the stack sent for each read: parity mismatch and the symbols that
  // differ from the stored codeword, per codeword and pin
  typedef struct {
    bit                  missing;
    bit                  par_bad;
    bit [NUM_PINS-1:0]   err_pins;
    int unsigned         errs[NUM_CW];
    bit                  pin_low[NUM_PINS];
    bit                  pin_high[NUM_PINS];
  } sent_t;

  sent_t       sent[int unsigned];
  rd_result_t  stash_res;
  int unsigned stash_rid;
  bit          stash_valid;
  int unsigned dead_accepts;
  int unsigned dead_retries;

  rd_result_t  rd_results   [int unsigned];
  merge_done_t merge_results[int unsigned];
  bit          pending_read [int unsigned];

  // Dead-pin mark of the write path, changed by mark_changer, and the mark
  // driven in each cycle. Write data on the PHY in cycle X uses the mark
  // driven in cycle X - 2.
  dead_pin_t wr_dead_pin_next;
  dead_pin_t dead_pin_hist[int unsigned];

  // The stack's write-parity check: a pin stuck on the link reaches the
  // stack at its level, a pin stuck inside the stack is checked as driven.
  // Parity for the marked pin is left out or kept in as the rules say: a
  // write-parity error on a word sent under the current choice and mark,
  // whose marked pin has odd parity in a beat group, switches the choice,
  // and a new mark starts with the pin left out. Words in cycle X use the
  // choice after the errors and mark changes up to cycle X - 2.
  typedef enum int unsigned {
    WR_PIN_NONE,
    WR_PIN_LINK,
    WR_PIN_INSIDE
  } wr_pin_e;

  typedef struct {
    bit          odd;
    bit          full;
    int unsigned generation;
  } wpe_blame_t;

  wr_pin_e     wr_pin_kind;
  bit          model_full;
  int unsigned model_generation;
  bit          model_full_hist[int unsigned];
  int unsigned model_generation_hist[int unsigned];
  wpe_blame_t  wpe_due[int unsigned];
  string       wpe_keys[] = '{
      "switch to the pin kept in",
      "switch back to the pin left out",
      "words with the marked pin kept in",
      "words, inside pin marked",
      "words, link pin marked",
      "errors, inside pin marked"
  };
  dead_pin_t   last_wr_mark;
  int unsigned wpe_count[string];

  // Drive inputs at the falling edge for the cycle that follows
  issue_info_t no_issue;

  always @(negedge clk) begin
    issue_info_t info;
    col_issue_t  next_col;
    phy_data_t   word;
    int unsigned line;
    int unsigned first;
    int unsigned second;
    int unsigned cw;
    int unsigned latency;
    symbol_t     flip;
    rd_result_t  res;
    fill_req_t   fill_req;
    col_req_t    req;

    if (!rst_n) begin
      col_now     = '0;
      col_issue   = '0;
      fill_valid  = 1'b0;
      phy_rdata   = '0;
      issue_q     = no_issue;
      wr_dead_pin = '0;
      phy_wpe     = 1'b0;
    end else begin
      // col_issue is col_now of the cycle before
      col_issue = col_now;
      issue_q   = issue_now;
      wr_dead_pin = wr_dead_pin_next;
      dead_pin_hist[cycle] = wr_dead_pin;
      if (dead_pin_hist.exists(cycle - 8)) dead_pin_hist.delete(cycle - 8);

      // Parity choice for the marked pin: a new mark first, then an error
      phy_wpe = 1'b0;
      if (wr_dead_pin != last_wr_mark) begin
        model_full = 1'b0;
        model_generation++;
      end else if (wpe_due.exists(cycle)) begin
        wpe_blame_t blame;
        blame = wpe_due[cycle];
        if (blame.odd && blame.full == model_full && blame.generation == model_generation) begin
          wpe_count[model_full ? "switch back to the pin left out" : "switch to the pin kept in"]++;
          model_full = !model_full;
        end
      end
      if (wpe_due.exists(cycle)) begin
        phy_wpe = 1'b1;
        wpe_due.delete(cycle);
      end
      last_wr_mark = wr_dead_pin;
      model_full_hist[cycle] = model_full;
      model_generation_hist[cycle] = model_generation;
      if (model_full_hist.exists(cycle - 8)) begin
        model_full_hist.delete(cycle - 8);
        model_generation_hist.delete(cycle - 8);
      end

      // Stack: write commands and reads on the PHY this cycle
      if (col_issue.valid && col_issue.write) begin
        wdata_due[cycle+32'(timing.wl)] = issue_q;
      end
      if (col_issue.valid && !col_issue.write) begin
        read_cycle[32'(col_issue.rd.entry)] = cycle;
        line = issue_q.line;
        word.valid = 1'b1;
        word.data = cell_data[line];
        word.check = cell_check[line];
        case (issue_q.inject)
          INJ_ONE_SYMBOL: begin
            first = $urandom_range(63);
            flip  = 8'($urandom_range(255, 1));
            word.data[8*first+:8] ^= flip;
          end
          INJ_TWO_SYMBOLS: begin
            first  = $urandom_range(35);
            second = (first + 1 + $urandom_range(34)) % 36;
            cw     = $urandom_range(1);
            flip   = 8'($urandom_range(255, 1));
            if (first < RS_K) word.data[8*(RS_K*cw+first)+:8] ^= flip;
            else word.check[8*(RS_CHECK*cw+first-RS_K)+:8] ^= flip;
            flip = 8'($urandom_range(255, 1));
            if (second < RS_K) word.data[8*(RS_K*cw+second)+:8] ^= flip;
            else word.check[8*(RS_CHECK*cw+second-RS_K)+:8] ^= flip;
          end
          default: ;
        endcase
        if (issue_q.inject == INJ_DEAD_PIN_CELL) begin
          first = $urandom_range(63);
          flip  = 8'($urandom_range(255, 1));
          word.data[8*first+:8] ^= flip;
        end
        // Cell errors keep good parity, link errors do not
        word.par = tb_parity(word.data, word.check);
        if (issue_q.inject == INJ_PARITY) begin
          first = $urandom_range(3);
          word.par[first] ^= 1'b1;
        end
        // A stuck pin shows one level on all 16 beats
        if (issue_q.inject inside {INJ_DEAD_PIN, INJ_DEAD_PIN_CELL}) begin
          symbol_t level;
          level = stuck_level ? 8'hFF : 8'h00;
          for (int unsigned c = 0; c < NUM_CW; c++) begin
            if (stuck_pin < RS_K) word.data[8*(RS_K*c+stuck_pin)+:8] = level;
            else word.check[8*(RS_CHECK*c+stuck_pin-RS_K)+:8] = level;
          end
        end
        if (issue_q.inject == INJ_MISSING) word = '0;
        begin
          sent_t info;
          info.missing = (issue_q.inject == INJ_MISSING);
          info.par_bad = !info.missing && (word.par != tb_parity(word.data, word.check));
          info.err_pins = '0;
          for (int unsigned c = 0; c < NUM_CW; c++) begin
            info.errs[c] = 0;
            for (int unsigned i = 0; i < RS_N; i++) begin
              if (!info.missing && tb_symbol(word.data, word.check, c, i) !=
                  tb_symbol(cell_data[line], cell_check[line], c, i)) begin
                info.errs[c]++;
                info.err_pins[i] = 1'b1;
              end
            end
          end
          for (int unsigned i = 0; i < RS_N; i++) begin
            info.pin_low[i]  = (tb_symbol(word.data, word.check, 0, i) == 8'h00) &&
                               (tb_symbol(word.data, word.check, 1, i) == 8'h00);
            info.pin_high[i] = (tb_symbol(word.data, word.check, 0, i) == 8'hFF) &&
                               (tb_symbol(word.data, word.check, 1, i) == 8'hFF);
          end
          sent[32'(col_issue.rd.entry)] = info;
        end
        rdata_due[cycle+32'(timing.rl)+32'(timing.phy_rd_delay)] = word;
      end

      // Stack: write data due now
      if (wdata_due.exists(cycle)) begin
        info = wdata_due[cycle];
        wdata_due.delete(cycle);
        if (!phy_wdata.valid) begin
          fail("write data missing");
        end else begin
          dead_pin_t  mark;
          beat_par_t  want_par;
          beat_par_t  seen_par;
          bit         full;
          wpe_blame_t blame;
          mark = dead_pin_hist.exists(cycle - 2) ? dead_pin_hist[cycle-2] : '0;
          full = model_full_hist.exists(cycle - 2) ? model_full_hist[cycle-2] : 1'b0;
          want_par = full ? tb_parity(phy_wdata.data, phy_wdata.check) :
              tb_parity_stuck(phy_wdata.data, phy_wdata.check, mark);
          if (phy_wdata.par != want_par) begin
            fail($sformatf("write parity %b, expected %b with mark %0d pin %0d level %0d, pin kept %0d",
                           phy_wdata.par, want_par, mark.valid, mark.pin, mark.level, full));
          end
          if (mark.valid) stuck_writes++;
          if (mark.valid && full) wpe_count["words with the marked pin kept in"]++;
          if (want_par != tb_parity(phy_wdata.data, phy_wdata.check)) stuck_parity_changes++;

          // What the stack checks, and the error it raises
          case (wr_pin_kind)
            WR_PIN_LINK:
            seen_par = tb_parity_stuck(phy_wdata.data, phy_wdata.check,
                                       '{valid: 1'b1, pin: pin_t'(stuck_pin), level: stuck_level});
            default: seen_par = tb_parity(phy_wdata.data, phy_wdata.check);
          endcase
          blame.odd = mark.valid && (tb_parity(phy_wdata.data, phy_wdata.check) !=
                                     tb_parity_stuck(phy_wdata.data, phy_wdata.check, mark));
          blame.full = full;
          blame.generation = model_generation_hist.exists(cycle - 2) ?
              model_generation_hist[cycle-2] : 0;
          if (seen_par != phy_wdata.par && timing.wpe_lat > timing.wl) begin
            wpe_due[cycle+32'(timing.wpe_lat)-32'(timing.wl)] = blame;
            if (mark.valid && 32'(mark.pin) == stuck_pin && wr_pin_kind != WR_PIN_NONE)
              wpe_count[wr_pin_kind == WR_PIN_LINK ? "errors, link pin marked" :
                        "errors, inside pin marked"]++;
          end
          if (mark.valid && 32'(mark.pin) == stuck_pin && wr_pin_kind != WR_PIN_NONE)
            wpe_count[wr_pin_kind == WR_PIN_LINK ? "words, link pin marked" :
                      "words, inside pin marked"]++;
          if (info.poison) begin
            if (!tb_is_codeword(phy_wdata.data, phy_wdata.check ^ POISON_CHECK)) begin
              fail("poison write is not a codeword under the poison pattern");
            end
          end else begin
            if (!tb_is_codeword(phy_wdata.data, phy_wdata.check)) fail("write data not a codeword");
            if (phy_wdata.data != info.expect_data) begin
              fail($sformatf("line %0d: write data differs from the reference", info.line));
            end
          end
          cell_data[info.line]  = phy_wdata.data;
          cell_check[info.line] = phy_wdata.check;
        end
      end else if (phy_wdata.valid) begin
        fail("unexpected write data");
      end

      // Read data due now
      if (rdata_due.exists(cycle)) begin
        phy_rdata = rdata_due[cycle];
        rdata_due.delete(cycle);
      end else begin
        phy_rdata = '0;
      end

      // Events and pin observations follow their result by one cycle
      if (stash_valid) begin
        stash_res.event_bits = rd_event;
        stash_res.obs = pin_obs;
        rd_results[stash_rid] = stash_res;
        stash_valid = 1'b0;
      end else if (rd_event != '0 || pin_obs != '0) begin
        fail("read event or pin observation without a result");
      end

      // Outputs of the read path
      if (rd_done.valid) begin
        if (!pending_read.exists(32'(rd_done.entry)))
          fail($sformatf("rd_done for idle entry %0d", rd_done.entry));
        res.rob_seen = 1'b0;
        res.merge_seen = 1'b0;
        // Clean lines take capture, syndrome and select, corrected ones 4 more
        latency = cycle - read_cycle[32'(rd_done.entry)] - 32'(timing.rl) -
            32'(timing.phy_rd_delay) - hold_cycles();
        if (latency == 3) fast_results++;
        else if (latency == 7) slow_results++;
        else fail($sformatf("read result %0d cycles after its data", latency));
        res.status = rd_done.status;
        if (rob_wr.valid) begin
          res.rob_seen = 1'b1;
          res.rob = rob_wr;
        end
        if (merge_data.valid) begin
          res.merge_seen = 1'b1;
          res.merge = merge_data;
        end
        stash_res = res;
        stash_rid = 32'(rd_done.entry);
        stash_valid = 1'b1;
        pending_read.delete(32'(rd_done.entry));
      end else if (rob_wr.valid || merge_data.valid) begin
        fail("read data without rd_done");
      end
      if (merge_done.valid) merge_results[32'(merge_done.entry)] = merge_done;

      // Fill port, one per cycle while ready
      fill_valid = 1'b0;
      if (fill_ready && fill_reqs.size() != 0) begin
        fill_req = fill_reqs.pop_front();
        fill_valid = 1'b1;
        fill_entry = fill_req.entry;
        fill_data = fill_req.data;
        fill_strb = fill_req.strb;
        fill_done[fill_req.id] = cycle;
      end

      // Column grant: writes wait while wr_pick_hold is up. The hold depends
      // on col_issue, so let it settle first.
      #0.25;
      next_col  = '0;
      issue_now = no_issue;
      foreach (col_reqs[index]) begin
        req = col_reqs[index];
        // A replayed write, like one from the retry engine, ignores the hold
        if (req.write && wr_pick_hold && !req.replay) begin
          held_writes++;
          continue;
        end
        if (req.write && wr_pick_hold) replays_in_hold++;
        next_col.valid        = 1'b1;
        next_col.write        = req.write;
        next_col.rd           = req.tag;
        next_col.wr           = req.entry;
        next_col.poison       = req.poison;
        issue_now.valid       = 1'b1;
        issue_now.write       = req.write;
        issue_now.line        = req.line;
        issue_now.inject      = req.inject;
        issue_now.poison      = req.poison;
        issue_now.expect_data = req.write ? write_expect[req.id] : '0;
        granted[req.id]       = cycle;
        col_reqs.delete(index);
        break;
      end
      col_now = next_col;
    end
  end

  // Worker helpers. They poll instead of using wait, because Verilator
  // evaluates a wait on a task's local variables in the wrong frame when
  // several forked calls of the task are waiting.
  task automatic do_fill(wr_tag_t entry, line_data_t data, line_strb_t strb);
    int unsigned id = next_req_id++;
    fill_reqs.push_back('{entry: entry, data: data, strb: strb, id: id});
    while (!(fill_done.exists(id))) @(posedge clk);
    fill_done.delete(id);
  endtask

  task automatic do_write(int unsigned line, wr_tag_t entry, bit poison, line_data_t data);
    int unsigned id = next_req_id++;
    int unsigned at;
    write_expect[id] = data;
    col_reqs.push_back('{id: id, write: 1'b1, replay: ($urandom_range(9) == 0), tag: '0,
                       entry: entry, poison: poison, line: line, inject: INJ_NONE});
    while (!(granted.exists(id))) @(posedge clk);
    at = granted[id];
    granted.delete(id);
    write_expect.delete(id);
    // The data reaches the cells WL cycles after the command
    while (!(cycle > at + 2 + 32'(timing.wl))) @(posedge clk);
  endtask

  // A read to any destination, retried on link failure like the scheduler
  task automatic do_read(int unsigned line, rd_dest_e dest, wr_tag_t wr_entry, int unsigned rid,
                         output rd_result_t res, output bit poison_expected,
                         output rd_status_e final_status);
    for (int unsigned attempt = 0; attempt < 4; attempt++) begin
      int unsigned id = next_req_id++;
      inject_e inject;
      rd_status_e want;
      rd_cmd_tag_t tag;
      bit last = (attempt == 3);
      int unsigned pick = $urandom_range(99);
      sent_t info;
      bit one_pin_errs;
      bit accept;
      inject = (pick < 44) ? INJ_NONE : (pick < 56) ? INJ_ONE_SYMBOL : (pick < 66) ?
          INJ_TWO_SYMBOLS : (pick < 78) ? INJ_PARITY : (pick < 86) ? INJ_MISSING :
          (pick < 95) ? INJ_DEAD_PIN : INJ_DEAD_PIN_CELL;
      // Two more errors on a poisoned line may miscorrect, a limit of the code
      if (ref_poison[line] && inject == INJ_TWO_SYMBOLS) inject = INJ_ONE_SYMBOL;
      tag = '{
          entry: rd_tag_t'(rid),
          dest: dest,
          rob: rob_tag_t'(rid),
          wr_entry: wr_entry,
          last_try: last
      };
      pending_read[rid] = 1'b1;
      col_reqs.push_back('{id: id, write: 1'b0, replay: 1'b0, tag: tag, entry: '0,
                         poison: 1'b0, line: line, inject: inject});
      while (!(rd_results.exists(rid))) @(posedge clk);
      res = rd_results[rid];
      rd_results.delete(rid);
      info = sent[rid];
      sent.delete(rid);

      // A parity failure is taken without a retry while a pin is marked and
      // every symbol error of the read sits on that pin
      one_pin_errs = (info.err_pins != '0) && ((info.err_pins & (info.err_pins - 1)) == '0);
      accept = dead_pin.valid && info.par_bad && !ref_poison[line] &&
               one_pin_errs && info.err_pins[dead_pin.pin];
      if (info.missing && !last) want = RD_LINK_FAIL;
      else if (info.par_bad && !last && !accept) want = RD_LINK_FAIL;
      else if (info.missing || ref_poison[line]) want = RD_POISON;
      else if (info.err_pins != '0) want = RD_CORRECTED;
      else want = RD_CLEAN;
      if (accept && !last) dead_accepts++;
      if (inject inside {INJ_DEAD_PIN, INJ_DEAD_PIN_CELL} && want == RD_LINK_FAIL) dead_retries++;

      // Pin observation of every read whose data came
      if (res.obs.valid != !info.missing) fail("pin observation valid wrong");
      if (!info.missing) begin
        bit single;
        int unsigned pin;
        single = one_pin_errs && !ref_poison[line];
        pin = 0;
        for (int unsigned i = 0; i < NUM_PINS; i++) if (info.err_pins[i]) pin = i;
        if (res.obs.single_pin != single) fail($sformatf("single_pin %0d, expected %0d (pins %h)",
                                                         res.obs.single_pin, single, info.err_pins));
        else if (single && (32'(res.obs.pin) != pin ||
                            res.obs.level_valid != (info.pin_low[pin] || info.pin_high[pin]) ||
                            (res.obs.level_valid && res.obs.level != info.pin_high[pin])))
          fail($sformatf("pin observation %p, expected pin %0d low %0d high %0d", res.obs, pin,
                         info.pin_low[pin], info.pin_high[pin]));
        else if (!single && (res.obs.pin != '0 || res.obs.level_valid || res.obs.level))
          fail("pin fields set without a single pin");
      end
      if (res.event_bits != '0 && res.event_bits.line != line_of(rd_tag_t'(rid)))
        fail("read event carries the wrong line");

      if (res.status != want) begin
        fail($sformatf(
             "line %0d read %0d: status %s, expected %s (inject %s)",
             line,
             rid,
             res.status.name(),
             want.name(),
             inject.name()
             ));
      end
      poison_expected = (want == RD_POISON);
      final_status = want;
      if (want == RD_LINK_FAIL) begin
        if (res.rob_seen || res.merge_seen) fail("data delivered for a link failure");
        if (!res.event_bits.link_retry) fail("link retry not logged");
        continue;
      end
      if (res.event_bits.link_retry) fail("link retry logged for a read that was taken");
      if (want == RD_CORRECTED && res.event_bits.symbols == '0) fail("no symbol mask");
      if (res.event_bits.link_exhausted != (last && (info.par_bad || info.missing) && !accept))
        fail("exhausted retry logged wrongly");
      if (dest == DEST_AXI) begin
        if (!res.rob_seen || res.merge_seen) fail("AXI read not delivered to the reorder buffer");
        else if (res.rob.slot != rob_tag_t'(rid)) fail("wrong reorder slot");
        else if (res.rob.poison != poison_expected) fail("wrong poison on rob_wr");
        else if (!poison_expected && res.rob.data != ref_data[line]) fail("AXI read data wrong");
        if (poison_expected && !res.event_bits.uncorrectable) fail("uncorrectable not logged");
      end else begin
        if (!res.merge_seen || res.rob_seen) fail("merge read not delivered to the merge path");
        else if (res.merge.entry != wr_entry) fail("wrong merge entry");
        else if (res.merge.scrub != (dest == DEST_SCRUB)) fail("wrong scrub flag");
        else if (res.merge.poison != poison_expected) fail("wrong poison on merge_data");
        else if (!poison_expected && res.merge.data != ref_data[line]) fail("merge data wrong");
      end
      return;
    end
    final_status = RD_LINK_FAIL;
    fail("read did not finish in four tries");
  endtask

  // Pools
  bit line_busy[NumLines];
  bit entry_busy[NumEntries];
  bit rid_busy[128];
  int unsigned ops_done;
  int unsigned op_count[string];

  task automatic worker(int unsigned ops);
    for (int unsigned n = 0; n < ops; n++) begin
      int unsigned line;
      int unsigned entry;
      int unsigned rid;
      int unsigned kind = $urandom_range(99);
      rd_result_t res;
      bit poison;
      rd_status_e status;
      line_data_t data;
      line_strb_t strb;

      // Claim a line, a write entry and a read entry
      do line = $urandom_range(NumLines - 1); while (line_busy[line]);
      line_busy[line] = 1'b1;
      do entry = $urandom_range(NumEntries - 1); while (entry_busy[entry]);
      entry_busy[entry] = 1'b1;
      do rid = $urandom_range(127); while (rid_busy[rid]);
      rid_busy[rid] = 1'b1;

      for (int unsigned w = 0; w < AXI_DATA_W / 32; w++) data[32*w+:32] = $urandom();

      if (kind < 35) begin
        op_count["read"] = op_count["read"] + 1;
        do_read(line, DEST_AXI, '0, rid, res, poison, status);
      end else if (kind < 60) begin
        op_count["full write"] = op_count["full write"] + 1;
        do_fill(wr_tag_t'(entry), data, '1);
        do_write(line, wr_tag_t'(entry), 1'b0, data);
        ref_data[line]   = data;
        ref_poison[line] = 1'b0;
      end else if (kind < 90) begin
        line_data_t merged;
        op_count["partial write"] = op_count["partial write"] + 1;
        for (int unsigned w = 0; w < AXI_STRB_W / 32; w++) strb[32*w+:32] = $urandom();
        do_fill(wr_tag_t'(entry), data, strb);
        do_read(line, DEST_MERGE, wr_tag_t'(entry), rid, res, poison, status);
        while (!(merge_results.exists(entry))) @(posedge clk);
        if (merge_results[entry].poison != poison) fail("merge_done poison wrong");
        if (merge_results[entry].cancel) fail("partial-write merge cancelled");
        merge_results.delete(entry);
        for (int unsigned b = 0; b < LINE_BYTES; b++) begin
          merged[8*b+:8] = strb[b] ? data[8*b+:8] : ref_data[line][8*b+:8];
        end
        do_write(line, wr_tag_t'(entry), poison, merged);
        ref_data[line]   = merged;
        ref_poison[line] = poison;
      end else begin
        op_count["scrub"] = op_count["scrub"] + 1;
        do_read(line, DEST_SCRUB, wr_tag_t'(entry), rid, res, poison, status);
        while (!(merge_results.exists(entry))) @(posedge clk);
        // Only a corrected scrub is written back, and never as poison
        if (merge_results[entry].poison) fail("scrub merge_done with poison");
        if (merge_results[entry].cancel != (status != RD_CORRECTED)) begin
          fail($sformatf("scrub of line %0d read %s: cancel %0d", line, status.name(),
                         merge_results[entry].cancel));
        end
        if (merge_results[entry].cancel) begin
          scrub_cancels++;
        end else begin
          scrub_write_backs++;
          do_write(line, wr_tag_t'(entry), 1'b0, ref_data[line]);
        end
        merge_results.delete(entry);
      end

      line_busy[line] = 1'b0;
      entry_busy[entry] = 1'b0;
      rid_busy[rid] = 1'b0;
      ops_done++;
    end
  endtask

  // The dead-pin rules as written: the pin reads since the run last started,
  // the mark, and the mark that the outputs must show in the next cycle
  typedef struct {
    int unsigned pin;
    bit          level;
  } pin_read_t;

  pin_read_t   model_run[$];
  dead_pin_t   model_mark;
  bit          model_event;
  int unsigned dp_count[string];

  function automatic void model_step(dead_pin_cfg_t cfg, pin_obs_t obs);
    bit writing = cfg.set || cfg.clear;
    model_event = 1'b0;
    if (writing) begin
      // A register write decides, even against a run that completes now
      if (obs.valid && obs.single_pin && obs.level_valid && !model_mark.valid &&
          cfg.threshold != 0) begin
        dp_count["write meets an observation"]++;
      end
      model_run.delete();
      if (cfg.set && 32'(cfg.pin) < Pins) begin
        model_mark = '{valid: 1'b1, pin: cfg.pin, level: cfg.level};
        dp_count["software set"]++;
      end else begin
        model_mark = '0;
        if (cfg.set) dp_count["set with pin of 36 or more"]++;
      end
      return;
    end
    if (model_mark.valid || cfg.threshold == 0) begin
      model_run.delete();
      return;
    end
    if (!obs.valid || !obs.single_pin) return;
    if (!obs.level_valid) begin
      if (model_run.size() != 0) dp_count["run ended by a mixed pin"]++;
      model_run.delete();
      return;
    end
    if (model_run.size() != 0 &&
        (model_run[0].pin != 32'(obs.pin) || model_run[0].level != obs.level)) begin
      dp_count["run restarted on another pin"]++;
      model_run.delete();
    end
    model_run.push_back('{pin: 32'(obs.pin), level: obs.level});
    if (model_run.size() >= 32'(cfg.threshold)) begin
      model_mark = '{valid: 1'b1, pin: obs.pin, level: obs.level};
      model_event = 1'b1;
      model_run.delete();
      dp_count["hardware mark"]++;
    end
  endfunction

  // Mark that the detector alone would take, leaving out a register write
  function automatic dead_pin_t detector_alone(dead_pin_cfg_t cfg, pin_obs_t obs);
    int unsigned length = 1;
    if (model_mark.valid || cfg.threshold == 0) return model_mark;
    if (!obs.valid || !obs.single_pin || !obs.level_valid) return model_mark;
    if (model_run.size() != 0 && model_run[0].pin == 32'(obs.pin) &&
        model_run[0].level == obs.level) begin
      length = model_run.size() + 1;
    end
    if (length >= 32'(cfg.threshold)) return '{valid: 1'b1, pin: obs.pin, level: obs.level};
    return model_mark;
  endfunction

  task automatic run_dead_pin(int unsigned cycles);
    int unsigned favorite_pin = 5;
    bit favorite_level = 1'b0;
    byte unsigned threshold = 8;
    dead_pin_t want_mark;
    dead_pin_t want_next;
    bit want_event;
    model_mark = '0;
    model_event = 1'b0;
    model_run.delete();
    want_mark = '0;
    want_event = 1'b0;
    // The unit was reset with the rest and has seen nothing yet
    dp_cfg = '0;
    dp_cfg.threshold = threshold;
    dp_obs = '0;
    for (int unsigned n = 0; n < cycles; n++) begin
      int unsigned pick;
      @(negedge clk);
      // Outputs of the inputs of the cycle before
      if (dp_mark !== want_mark) begin
        fail($sformatf("dead-pin mark %0d pin %0d level %0d, expected %0d pin %0d level %0d",
                       dp_mark.valid, dp_mark.pin, dp_mark.level, want_mark.valid,
                       want_mark.pin, want_mark.level));
      end
      if (dp_event !== want_event) fail($sformatf("mark event %b, expected %b", dp_event, want_event));

      // New inputs
      if ($urandom_range(199) == 0) begin
        favorite_pin   = $urandom_range(Pins - 1);
        favorite_level = 1'($urandom_range(1));
      end
      dp_cfg.set   = 1'b0;
      dp_cfg.clear = 1'b0;
      pick = $urandom_range(999);
      if (pick < 12) begin
        // Register write: set, clear, an out-of-range pin or a threshold alone
        pick = $urandom_range(9);
        threshold = (pick < 2) ? 8'd0 : (pick < 4) ? 8'd1 : (pick < 9) ?
            byte'($urandom_range(12, 2)) : 8'd255;
        dp_cfg.threshold = threshold;
        dp_cfg.pin   = pin_t'($urandom_range(63));
        dp_cfg.level = 1'($urandom_range(1));
        // A write of THRESHOLD alone sends no pulse
        case ($urandom_range(4))
          0: dp_cfg.set = 1'b1;
          1: begin
            dp_cfg.set = 1'b1;
            dp_cfg.pin = pin_t'($urandom_range(Pins - 1));
          end
          2: dp_count["threshold alone"]++;
          default: dp_cfg.clear = 1'b1;
        endcase
      end
      dp_obs = '0;
      pick = $urandom_range(99);
      if (pick < 60) begin
        dp_obs.valid = 1'b1;
        if (pick < 35) begin
          dp_obs.single_pin  = 1'b1;
          dp_obs.pin         = pin_t'(favorite_pin);
          dp_obs.level_valid = 1'b1;
          dp_obs.level       = favorite_level;
        end else if (pick < 40) begin
          dp_obs.single_pin  = 1'b1;
          dp_obs.pin         = pin_t'($urandom_range(Pins - 1));
          dp_obs.level_valid = 1'b1;
          dp_obs.level       = 1'($urandom_range(1));
        end else if (pick < 42) begin
          dp_obs.single_pin = 1'b1;
          dp_obs.pin        = pin_t'($urandom_range(Pins - 1));
        end
      end
      want_next = detector_alone(dp_cfg, dp_obs);
      model_step(dp_cfg, dp_obs);
      want_mark  = model_mark;
      want_event = model_event;
      // The data paths see a hardware mark in the cycle of its observation,
      // and a written mark only from the cycle after the pulse
      if (!(dp_cfg.set || dp_cfg.clear)) want_next = want_mark;
      #0.1;
      if (dp_mark_next !== want_next) begin
        fail($sformatf("next mark %0d pin %0d level %0d, expected %0d pin %0d level %0d",
                       dp_mark_next.valid, dp_mark_next.pin, dp_mark_next.level, want_next.valid,
                       want_next.pin, want_next.level));
      end
    end
    @(negedge clk);
    dp_cfg = '0;
    dp_obs = '0;
    foreach (dp_count[key]) $display("  dead pin, %s: %0d", key, dp_count[key]);
    foreach (dp_count[key]) if (dp_count[key] == 0) fail({"dead pin: never ", key});
    if (dp_count.size() != 7) fail("dead pin: a rule was never exercised");
  endtask

  task automatic run_set(int unsigned wl, int unsigned rl, int unsigned rd_delay,
                         int unsigned alert_lat, bit mark_reads);
    timing = '0;
    timing.wl = lat_t'(wl);
    timing.rl = lat_t'(rl);
    timing.phy_rd_delay = 3'(rd_delay);
    timing.alert_lat = lat_t'(alert_lat);
    timing.wpe_lat = lat_t'((wl + 3 > 31) ? 31 : wl + 3);
    stuck_pin = $urandom_range(NUM_PINS - 1);
    stuck_level = 1'($urandom_range(1));
    wr_pin_kind = wr_pin_e'($urandom_range(2));
    dead_pin = '{valid: mark_reads, pin: pin_t'(stuck_pin), level: stuck_level};
    repeat (4) @(posedge clk);
    ops_done = 0;
    for (int unsigned w = 0; w < NumWorkers; w++) begin
      fork
        worker(OpsPerSet / NumWorkers);
      join_none
    end
    // The mark changes at random times, also under writes in flight
    while (!(ops_done == NumWorkers * (OpsPerSet / NumWorkers))) begin
      @(posedge clk);
      if ($urandom_range(299) == 0) begin
        dead_pin_t mark;
        mark.valid = ($urandom_range(3) != 0);
        mark.pin   = !mark.valid ? '0 : ($urandom_range(3) != 0) ? pin_t'(stuck_pin) :
            pin_t'($urandom_range(Pins - 1));
        mark.level = mark.valid ? 1'($urandom_range(1)) : 1'b0;
        wr_dead_pin_next = mark;
      end
    end
    repeat (64) @(posedge clk);
    if (col_reqs.size() != 0 || wdata_due.num() != 0 || rdata_due.num() != 0) begin
      fail("requests left over");
    end
    $display("timing WL %0d RL %0d delay %0d alert %0d, dead pin %0d marked %0d, write side %s: %0d operations",
             wl, rl, rd_delay, alert_lat, stuck_pin, mark_reads, wr_pin_kind.name(), ops_done);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    held_writes = 0;
    replays_in_hold = 0;
    fast_results = 0;
    slow_results = 0;
    stuck_writes = 0;
    stuck_parity_changes = 0;
    scrub_cancels = 0;
    scrub_write_backs = 0;
    wr_dead_pin_next = '0;
    last_wr_mark = '0;
    model_full = 1'b0;
    model_generation = 0;
    wr_pin_kind = WR_PIN_NONE;
    next_req_id = 0;
    no_issue = '{
        valid: 1'b0,
        write: 1'b0,
        line: 0,
        inject: INJ_NONE,
        poison: 1'b0,
        expect_data: '0
    };
    issue_now = no_issue;
    issue_q = no_issue;
    timing = '0;
    timing.wl = 3;
    timing.rl = 8;
    for (int unsigned l = 0; l < NumLines; l++) begin
      ref_data[l]   = '0;
      ref_poison[l] = 1'b0;
      cell_data[l]  = '0;
      cell_check[l] = '0;
    end
    col_now = '0;
    col_issue = '0;
    fill_valid = 1'b0;
    fill_entry = '0;
    fill_data = '0;
    fill_strb = '0;
    phy_rdata = '0;
    dead_pin = '0;
    stash_valid = 1'b0;
    dead_accepts = 0;
    dead_retries = 0;
    dp_cfg = '0;
    dp_obs = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_set(3, 8, 0, 6, 1);
    run_set(2, 2, 0, 0, 0);
    run_set(31, 31, 7, 31, 1);
    run_set(20, 5, 3, 2, 0);
    run_set(9, 14, 1, 1, 1);
    run_set(3, 2, 0, 20, 1);
    run_set(4, 3, 1, 31, 0);
    run_dead_pin(200000);

    foreach (op_count[key]) $display("  %s: %0d", key, op_count[key]);
    $display("  writes held for a merge: %0d, replayed writes during a hold: %0d", held_writes,
             replays_in_hold);
    if (held_writes == 0 || replays_in_hold == 0) fail("merge hold never met a write");
    $display("  read results 3 cycles after the data: %0d, 7 cycles: %0d", fast_results,
             slow_results);
    if (fast_results == 0 || slow_results == 0) fail("fast or correction path not used");
    $display("  dead-pin reads taken without a retry: %0d, retried: %0d", dead_accepts,
             dead_retries);
    if (dead_accepts == 0 || dead_retries == 0) fail("dead-pin acceptance not exercised both ways");
    $display("  writes under a dead-pin mark: %0d, with parity changed by it: %0d", stuck_writes,
             stuck_parity_changes);
    if (stuck_parity_changes == 0) fail("no write parity changed by a dead-pin mark");
    foreach (wpe_count[key]) $display("  write parity, %s: %0d", key, wpe_count[key]);
    foreach (wpe_keys[i]) if (!wpe_count.exists(wpe_keys[i])) fail({"write parity: never ", wpe_keys[i]});
    // With the pin kept in, a pin stuck inside the stack stops failing, so
    // errors are rare against the words; on the link the pin is left out
    if (wpe_count["errors, inside pin marked"] * 8 > wpe_count["words, inside pin marked"])
      fail("writes with a marked pin stuck inside the stack still fail write parity often");
    if (wpe_count["errors, link pin marked"] * 8 > wpe_count["words, link pin marked"])
      fail("writes with a marked pin stuck on the link fail write parity often");
    $display("  scrubs cancelled: %0d, written back: %0d", scrub_cancels, scrub_write_backs);
    if (scrub_cancels == 0 || scrub_write_backs == 0) fail("scrub cancel or write-back not seen");
    if (errors != 0) begin
      $display("FAIL: data paths, %0d errors", errors);
      $fatal(1, "data path testbench failed");
    end
    $display("PASS: data paths");
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $fatal(1, "FAIL: watchdog expired");
  end

endmodule
