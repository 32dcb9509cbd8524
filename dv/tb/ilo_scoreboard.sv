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
    if (b.resp != RESP_OKAY) error($sformatf("BRESP %s for %s", b.resp.name(), txn.describe()));
    foreach (txn.visits[i]) begin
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
      if (!res.ok) begin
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
  endfunction
endclass
