// Transaction checks of one AXI port against the reference model

import ilo_pkg::*;

// One line visit of a burst: consecutive beats on one line
class ilo_visit;
  longint unsigned line;
  int unsigned     first;
  int unsigned     last;
  // write: merged data and the write's number; read: window and first beat
  line_data_t      data;
  line_strb_t      strb;
  int unsigned     index;
  int unsigned     low;
  int unsigned     high;
  axi_resp_e       resp;
  bit              ok;
endclass

// One copy of a line as the stack sent it, decoded by the reference code.
// injected is the largest number of symbols of one codeword that the stack
// changed against the line the controller wrote.
typedef struct {
  longint unsigned cycle;
  bit              decoded;
  int unsigned     injected;
  ilo_rs_status_e  status;
  line_data_t      data;
} ilo_line_copy_t;

class ilo_scoreboard;
  string           name;
  int unsigned     addr_w;
  ilo_ref_model    model;

  // Burst bookkeeping
  ilo_axi_txn      wr_order[$];
  ilo_axi_txn      wr_by_id[int unsigned][$];
  ilo_axi_txn      rd_by_id[int unsigned][$];

  // Results
  int unsigned     errors = 0;
  int unsigned     max_errors = 20;
  bit              whole_line = 1;
  // After a fatal error any outstanding read may end in SLVERR with zero data
  bit              fatal_slverr = 0;
  int unsigned     cov_fatal_slverr = 0;
  // After a fatal error a write whose B was still owed may end in SLVERR. Its
  // data may or may not have reached the stack, so it is not committed.
  bit              fatal_bresp = 0;
  int unsigned     cov_fatal_bresp = 0;
  int unsigned     reads_done = 0;
  int unsigned     writes_done = 0;
  int unsigned     read_visits = 0;
  int unsigned     write_visits = 0;
  int unsigned     b_visits = 0;
  int unsigned     aw_count = 0;
  int unsigned     ar_count = 0;
  int unsigned     r_beats = 0;

  // Cover points
  int unsigned     cov_race = 0;
  int unsigned     cov_old_seen = 0;
  int unsigned     cov_new_seen = 0;
  int unsigned     cov_revisit = 0;
  int unsigned     cov_partial = 0;
  int unsigned     cov_narrow = 0;
  int unsigned     cov_burst[axi_burst_e];
  int unsigned     cov_slverr = 0;
  int unsigned     cov_interleave = 0;
  int unsigned     last_r_id = 0;
  bit              last_r_mid = 0;

  // Copies read from the stack, kept while check_copies is set. A read may
  // return what the code makes of an injected pattern of three or more
  // symbols: SLVERR where it is uncorrectable, or the codeword it decodes to.
  bit              check_copies = 0;
  ilo_line_copy_t  copies[longint unsigned][$];
  int unsigned     fail_run[longint unsigned];
  longint unsigned beyond_since[longint unsigned];
  int unsigned     copies_seen = 0;
  int unsigned     copies_retried = 0;
  int unsigned     copies_exhausted = 0;
  int unsigned     copies_corrected = 0;
  int unsigned     copies_uncorrectable = 0;
  int unsigned     copies_beyond = 0;
  int unsigned     cov_beyond_code = 0;
  bit              dead_mark = 0;
  int unsigned     dead_pin = 0;
  bit              dead_level = 0;
  int unsigned     dead_threshold = 8;
  int unsigned     dead_run = 0;
  int unsigned     dead_run_pin = 0;
  bit              dead_run_level = 0;
  int unsigned     dead_marks = 0;
  // Copies accepted under a hardware mark that came within MARK_FLIGHT
  // cycles of it. The controller may still have retried them, because a
  // read in flight across a change of the mark may see either mark.
  localparam longint MARK_FLIGHT = 32;
  longint          dead_mark_cycle = -1;
  int unsigned     copies_across_mark = 0;

  // +TRACE_AXI prints every accepted burst and every response
  bit              trace;

  function new(string name, int unsigned addr_w);
    this.name   = name;
    this.addr_w = addr_w;
    model       = new();
    trace       = $test$plusargs("TRACE_AXI");
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_errors) $display("ERROR %s: %s", name, text);
    if (errors == max_errors) $display("ERROR %s: further errors not printed", name);
  endfunction

  // AXI address arithmetic
  static function longint unsigned beat_addr(axi_ax_t ax, int unsigned beat);
    longint unsigned size_bytes = 64'd1 << ax.size;
    longint unsigned start = ax.addr;
    longint unsigned aligned = start & ~(size_bytes - 1);
    longint unsigned total = size_bytes * (longint'(ax.len) + 1);
    longint unsigned lower;
    case (ax.burst)
      BURST_FIXED: return start;
      BURST_WRAP: begin
        lower = start & ~(total - 1);
        return lower + ((start - lower + beat * size_bytes) & (total - 1));
      end
      default: return beat == 0 ? start : aligned + beat * size_bytes;
    endcase
  endfunction

  static function line_strb_t beat_lanes(axi_ax_t ax, int unsigned beat);
    longint unsigned addr = beat_addr(ax, beat);
    int unsigned size_bytes = 1 << ax.size;
    int unsigned low = addr % LINE_BYTES;
    int unsigned high = ((addr & ~longint'(size_bytes - 1)) % LINE_BYTES) + size_bytes - 1;
    line_strb_t lanes = '0;
    for (int unsigned b = low; b <= high; b++) lanes[b] = 1'b1;
    return lanes;
  endfunction

  function longint unsigned line_of(longint unsigned addr);
    return (addr & ((64'd1 << addr_w) - 1)) >> LINE_OFFSET_W;
  endfunction

  function void split(ilo_axi_txn txn);
    ilo_visit list[$];
    for (int unsigned beat = 0; beat < txn.beats(); beat++) begin
      longint unsigned line = line_of(beat_addr(txn.ax, beat));
      if (list.size() == 0 || list[$].line != line) begin
        ilo_visit v = new();
        v.line  = line;
        v.first = beat;
        list.push_back(v);
      end
      list[$].last = beat;
    end
    txn.visits = list;
    if (txn.ax.size != 3'd6) cov_narrow++;
    cov_burst[txn.ax.burst]++;
    for (int i = 0; i < list.size(); i++)
      for (int j = i + 1; j < list.size(); j++) if (list[i].line == list[j].line) cov_revisit++;
  endfunction

  function ilo_visit visit_of(ilo_axi_txn txn, int unsigned beat);
    foreach (txn.visits[i]) if (beat <= txn.visits[i].last) return txn.visits[i];
    return null;
  endfunction

  // Write side
  function void aw_accepted(ilo_axi_txn txn, longint unsigned cycle);
    txn.accepted   = 1;
    txn.addr_cycle = cycle;
    aw_count++;
    if (trace) $display("AXI @%0d %s AW %s", cycle, name, txn.describe());
    split(txn);
    txn.w_beats = 0;
    wr_order.push_back(txn);
    wr_by_id[txn.ax.id].push_back(txn);
  endfunction

  function void w_accepted(ilo_axi_txn txn, int unsigned beat, longint unsigned cycle);
    ilo_visit   v;
    line_strb_t lanes;
    if (!txn.accepted) begin
      error($sformatf("W beat %0d accepted before its AW: %s", beat, txn.describe()));
      return;
    end
    v     = visit_of(txn, beat);
    lanes = beat_lanes(txn.ax, beat);
    if ((txn.strb[beat] & ~lanes) != '0) error($sformatf("testbench drove strobes off the lanes: %s", txn.describe()));
    if (beat == v.first) begin
      v.data = '0;
      v.strb = '0;
    end
    for (int b = 0; b < AXI_STRB_W; b++) if (txn.strb[beat][b]) v.data[8*b+:8] = txn.data[beat][8*b+:8];
    v.strb |= txn.strb[beat];
    if (beat == v.last) begin
      ilo_ref_step_t   s;
      ilo_ref_result_t r;
      s.op    = REF_WRITE;
      s.line  = v.line;
      s.data  = v.data;
      s.strb  = v.strb;
      s.cycle = cycle;
      r       = model.step(s);
      v.index = r.index;
      write_visits++;
      if (!(&v.strb)) cov_partial++;
    end
    txn.w_beats = beat + 1;
    txn.w_end   = cycle;
  endfunction

  function void b_received(axi_b_t b, longint unsigned cycle);
    ilo_axi_txn txn;
    if (!wr_by_id.exists(b.id) || wr_by_id[b.id].size() == 0) begin
      error($sformatf("B for id %0d with no write outstanding", b.id));
      return;
    end
    txn = wr_by_id[b.id].pop_front();
    if (trace) $display("AXI @%0d %s B %s %s", cycle, name, b.resp.name(), txn.describe());
    if (wr_order[0] != txn) error($sformatf("B out of AW order: got %s, oldest is %s", txn.describe(), wr_order[0].describe()));
    foreach (wr_order[i]) begin
      if (wr_order[i] == txn) begin
        wr_order.delete(i);
        break;
      end
    end
    if (txn.w_beats != txn.beats() || txn.w_end >= cycle) error($sformatf("B before the last W beat: %s", txn.describe()));
    if (b.resp == RESP_SLVERR && fatal_bresp) begin
      txn.slverr_beats = 1;
      cov_fatal_bresp++;
    end else if (b.resp != RESP_OKAY) begin
      error($sformatf("BRESP %s for %s", b.resp.name(), txn.describe()));
    end
    if (txn.slverr_beats == 0) foreach (txn.visits[i]) begin
      ilo_ref_step_t s;
      s.op    = REF_COMMIT;
      s.line  = txn.visits[i].line;
      s.index = txn.visits[i].index;
      void'(model.step(s));
    end
    txn.done             = 1;
    txn.done_cycle       = cycle;
    txn.first_resp_cycle = cycle;
    b_visits += txn.visits.size();
    txn.visits.delete();
    writes_done++;
  endfunction

  // Read side
  function void ar_accepted(ilo_axi_txn txn, longint unsigned cycle);
    txn.accepted   = 1;
    txn.addr_cycle = cycle;
    ar_count++;
    if (trace) $display("AXI @%0d %s AR %s", cycle, name, txn.describe());
    split(txn);
    foreach (txn.visits[i]) begin
      ilo_ref_step_t   s;
      ilo_ref_result_t r;
      s.op   = REF_READ_OPEN;
      s.line = txn.visits[i].line;
      r      = model.step(s);
      txn.visits[i].low = r.index;
    end
    rd_by_id[txn.ax.id].push_back(txn);
  endfunction

  function void r_received(axi_r_t r, longint unsigned cycle);
    ilo_axi_txn  txn;
    ilo_visit    v;
    int unsigned beat;
    if (!rd_by_id.exists(r.id) || rd_by_id[r.id].size() == 0) begin
      error($sformatf("R beat for id %0d with no read outstanding", r.id));
      return;
    end
    txn  = rd_by_id[r.id][0];
    beat = txn.beats_seen++;
    if (trace) $display("AXI @%0d %s R beat %0d %s %s", cycle, name, beat, r.resp.name(), txn.describe());
    v    = visit_of(txn, beat);
    if (beat == 0) txn.first_resp_cycle = cycle;
    if (last_r_mid && r.id != last_r_id) cov_interleave++;
    last_r_id  = r.id;
    last_r_mid = !r.last;
    r_beats++;

    if (r.last != (beat == txn.beats() - 1))
      error($sformatf("RLAST %0d on beat %0d of %s", r.last, beat, txn.describe()));
    if (r.resp != RESP_OKAY && r.resp != RESP_SLVERR)
      error($sformatf("RRESP %s on beat %0d of %s", r.resp.name(), beat, txn.describe()));
    if (r.resp == RESP_SLVERR) txn.slverr_beats++;

    if (beat == v.first && fatal_slverr && r.resp == RESP_SLVERR) begin
      if (r.data != '0) error($sformatf("SLVERR beat %0d of %s carries data", beat, txn.describe()));
      v.high = v.low;
      v.data = r.data;
      v.resp = r.resp;
      v.ok   = 0;
      cov_fatal_slverr++;
    end else if (beat == v.first) begin
      ilo_ref_step_t   s;
      ilo_ref_result_t res;
      s.op        = REF_READ_CHECK;
      s.line      = v.line;
      s.min_index = v.low;
      s.max_index = model.visible_before(v.line, cycle);
      s.data      = r.data;
      s.strb      = whole_line ? '1 : beat_lanes(txn.ax, beat);
      s.poisoned  = (r.resp == RESP_SLVERR);
      res         = model.step(s);
      v.high      = s.max_index;
      v.data      = r.data;
      v.resp      = r.resp;
      v.ok        = res.ok;
      v.index     = res.index;
      if (!res.ok && check_copies && copy_allows(v.line, txn.addr_cycle, cycle, r.data, s.poisoned)) begin
        v.ok    = 1;
        v.index = 0;
        cov_beyond_code++;
        $display("NOTE %s @%0d: read line 0x%0h %s, allowed by an injected pattern beyond the code", name,
                 cycle, v.line, r.resp.name());
      end else if (!res.ok) begin
        ilo_line_state_t expect_state = model.newest(v.line, s.max_index);
        error($sformatf("read line 0x%0h beat %0d of %s: %s; seen %s %h, newest allowed %s %h", v.line,
                        beat, txn.describe(), res.why, r.resp.name(), r.data[63:0],
                        expect_state.poisoned ? "poisoned" : "data", expect_state.data[63:0]));
      end else begin
        if (v.low != v.high) cov_race++;
        if (res.index < v.high) cov_old_seen++;
        if (res.index > v.low) cov_new_seen++;
      end
    end else if (r.resp != v.resp || (r.resp == RESP_OKAY && !same_lanes(r.data, v.data, txn.ax, beat))) begin
      error($sformatf("beat %0d of %s differs from the first beat of its line visit", beat, txn.describe()));
    end

    if (beat == v.last) begin
      ilo_ref_step_t s;
      s.op        = REF_READ_CLOSE;
      s.line      = v.line;
      s.min_index = v.low;
      s.index     = v.ok ? v.index : 0;
      s.poisoned  = (v.resp == RESP_SLVERR);
      void'(model.step(s));
      read_visits++;
      if (v.resp == RESP_SLVERR) cov_slverr++;
    end

    if (beat == txn.beats() - 1) begin
      void'(rd_by_id[r.id].pop_front());
      txn.done       = 1;
      txn.done_cycle = cycle;
      txn.visits.delete();
      reads_done++;
    end
  endfunction

  // A line read from the stack. A copy that fails beat-group parity is
  // retried, unless it is the fourth try of its read (the decoder decides,
  // and missing data answers SLVERR) or a dead pin is marked and the
  // decoder corrected that pin alone.
  function void add_copy(longint unsigned line, longint unsigned cycle, line_data_t data, check_t check,
                         line_data_t written_data, check_t written_check, bit parity_ok, bit lost);
    ilo_line_copy_t         copy;
    line_data_t             diff_data = data ^ written_data;
    check_t                 diff_check = check ^ written_check;
    check_t                 fixed_check = check;
    logic [NUM_CW*RS_N-1:0] mask = '0;
    int                     pin = -1;
    bit                     level_valid = 0;
    bit                     level = 0;
    bit                     accepted;
    int unsigned            run = fail_run.exists(line) ? fail_run[line] : 0;
    copies_seen++;
    copy.cycle    = cycle;
    copy.injected = 0;
    copy.data     = data;
    copy.status   = RS_UNCORRECTABLE;
    if (!lost) begin
      for (int cw = 0; cw < NUM_CW; cw++) begin
        int unsigned w = ilo_rs_ref::weight(diff_data, diff_check, cw);
        if (w > copy.injected) copy.injected = w;
      end
      // The decoder corrects its copy in place, and the level of a check
      // pin must come from the check symbols as received
      copy.status = ilo_rs_ref::decode(copy.data, fixed_check, mask);
      if (copy.status == RS_CORRECTED) pin = single_pin(mask);
      if (pin >= 0) begin
        symbol_t s0 = ilo_rs_ref::get(data, check, 0, pin);
        symbol_t s1 = ilo_rs_ref::get(data, check, 1, pin);
        level_valid = (s0 == s1) && (s0 == 8'h00 || s0 == 8'hFF);
        level       = s0[0];
      end
    end

    accepted = !lost && (parity_ok || (dead_mark && pin >= 0 && pin == int'(dead_pin)));
    if (accepted && !parity_ok && dead_mark_cycle >= 0 && longint'(cycle) <= dead_mark_cycle + MARK_FLIGHT)
      copies_across_mark++;
    if (accepted) begin
      copy.decoded = 1;
      run = 0;
    end else begin
      run++;
      copy.decoded = run >= 4;
      if (run >= 4) begin
        copies_exhausted++;
        run = 0;
      end else begin
        copies_retried++;
      end
    end
    fail_run[line] = run;

    // Every try whose data arrived feeds the detector, retried tries too
    if (!lost && copy.status == RS_CORRECTED && pin >= 0) dead_observe(pin, level, level_valid, cycle);

    if (copy.decoded) begin
      if (lost) copy.injected = RS_N;
      if (copy.status == RS_CORRECTED) copies_corrected++;
      if (copy.status == RS_UNCORRECTABLE) copies_uncorrectable++;
      if (copy.injected >= 3) begin
        copies_beyond++;
        if (!beyond_since.exists(line)) beyond_since[line] = cycle;
      end
    end
    copies[line].push_back(copy);
    if (copies[line].size() > 64) void'(copies[line].pop_front());
  endfunction

  // The one pin that every corrected symbol sits on, or -1
  static function int single_pin(logic [NUM_CW*RS_N-1:0] mask);
    int pin = -1;
    for (int cw = 0; cw < NUM_CW; cw++) begin
      for (int i = 0; i < RS_N; i++) begin
        if (!mask[RS_N*cw+i]) continue;
        if (pin >= 0 && pin != i) return -1;
        pin = i;
      end
    end
    return pin;
  endfunction

  // Dead-pin detector as the interface specification gives it. A try
  // corrected on one pin alone is a pin read when that pin's 16 bits came in
  // at one level, and a mixed-pin try otherwise, which ends the run. Clean,
  // lost, uncorrectable and multi-pin tries leave the run alone.
  function void dead_observe(int pin, bit level, bit level_valid, longint unsigned cycle);
    if (dead_mark || dead_threshold == 0) begin
      dead_run = 0;
      return;
    end
    if (!level_valid) begin
      dead_run = 0;
      return;
    end
    if (dead_run > 0 && pin == int'(dead_run_pin) && level == dead_run_level) dead_run++;
    else begin
      dead_run       = 1;
      dead_run_pin   = pin;
      dead_run_level = level;
    end
    if (dead_run >= dead_threshold) begin
      dead_mark  = 1;
      dead_pin   = dead_run_pin;
      dead_level = dead_run_level;
      dead_marks++;
      dead_run   = 0;
      dead_mark_cycle = longint'(cycle);
      $display("NOTE %s: model marks pin %0d at level %0d", name, dead_pin, dead_level);
    end
  endfunction

  // A DEAD_PIN write: set or clear the mark, store the threshold, restart the run
  function void dead_write(bit valid, int unsigned pin, bit level, int unsigned threshold);
    dead_mark      = valid;
    dead_pin       = valid ? pin : 0;
    dead_level     = valid ? level : 0;
    dead_threshold = threshold;
    dead_run       = 0;
  endfunction

  // Once a line has had a decoded copy beyond the code, what the controller
  // wrote back from it (a poison word, or a merge of miscorrected data) is
  // allowed as well. That mark is kept for the rest of the test.
  function bit copy_allows(longint unsigned line, longint unsigned from, longint unsigned upto, line_data_t data,
                           bit slverr);
    if (!copies.exists(line)) return 0;
    foreach (copies[line][i]) begin
      ilo_line_copy_t c = copies[line][i];
      if (!c.decoded || c.cycle + 2 < from || c.cycle > upto) continue;
      if (c.injected < 3 && !(beyond_since.exists(line) && beyond_since[line] <= c.cycle)) continue;
      if (slverr ? c.status == RS_UNCORRECTABLE : (c.status != RS_UNCORRECTABLE && c.data == data)) return 1;
    end
    return 0;
  endfunction

  function bit same_lanes(line_data_t a, line_data_t b, axi_ax_t ax, int unsigned beat);
    line_strb_t lanes;
    if (whole_line) return a == b;
    lanes = beat_lanes(ax, beat);
    for (int i = 0; i < AXI_STRB_W; i++) if (lanes[i] && a[8*i+:8] != b[8*i+:8]) return 0;
    return 1;
  endfunction

  function int unsigned outstanding();
    int unsigned count = wr_order.size();
    foreach (rd_by_id[id]) count += rd_by_id[id].size();
    return count;
  endfunction

  function void report_outstanding();
    foreach (wr_order[i]) begin
      if (i < 4) $display("  %s: waiting for B (%0d of %0d W beats taken): %s", name, wr_order[i].w_beats,
                          wr_order[i].beats(), wr_order[i].describe());
    end
    foreach (rd_by_id[id]) begin
      if (rd_by_id[id].size() > 0) begin
        $display("  %s: waiting for R (%0d of %0d beats): %s", name, rd_by_id[id][0].beats_seen,
                 rd_by_id[id][0].beats(), rd_by_id[id][0].describe());
      end
    end
  endfunction

  // A line made uncorrectable behind the controller's back
  function void poison_line(longint unsigned line);
    ilo_ref_step_t   s;
    ilo_ref_result_t r;
    s.op   = REF_POISON;
    s.line = line;
    r      = model.step(s);
    if (!r.ok) error($sformatf("poisoning line 0x%0h: %s", line, r.why));
  endfunction

  // A line changed in the stack that reads back as other data
  function void alter_line(longint unsigned line, line_data_t data, bit poisoned);
    ilo_ref_step_t   s;
    ilo_ref_result_t r;
    s.op       = REF_ALTER;
    s.line     = line;
    s.data     = data;
    s.poisoned = poisoned;
    r          = model.step(s);
    if (!r.ok) error($sformatf("altering line 0x%0h: %s", line, r.why));
  endfunction

  // The controller was reset: drop every open burst and forget which posted
  // writes made it to the stack
  function void controller_reset();
    ilo_ref_step_t s;
    wr_order.delete();
    wr_by_id.delete();
    rd_by_id.delete();
    s.op = REF_RESET;
    void'(model.step(s));
  endfunction

  function void summary();
    $display("%s: %0d reads (%0d visits, %0d beats), %0d writes (%0d visits), %0d errors", name,
             reads_done, read_visits, r_beats, writes_done, write_visits, errors);
    $display("%s: cover race=%0d old=%0d new=%0d revisit=%0d partial=%0d narrow=%0d slverr=%0d interleave=%0d",
             name, cov_race, cov_old_seen, cov_new_seen, cov_revisit, cov_partial, cov_narrow, cov_slverr,
             cov_interleave);
    if (check_copies)
      $display("%s: copies %0d, retried %0d, exhausted %0d, corrected %0d, uncorrectable %0d, beyond the code %0d, allowed %0d",
               name, copies_seen, copies_retried, copies_exhausted, copies_corrected, copies_uncorrectable,
               copies_beyond, cov_beyond_code);
  endfunction
endclass
