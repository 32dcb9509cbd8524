// Reference model of the AXI-visible memory of one PC

import ilo_pkg::*;

// What software can see of one line
typedef struct packed {
  logic       poisoned;
  line_data_t data;
} ilo_line_state_t;

// One write visit, in the W order of its port
typedef struct {
  line_data_t      data;
  line_strb_t      strb;
  longint unsigned end_cycle;
} ilo_write_visit_t;

typedef struct {
  int unsigned     index;
  ilo_line_state_t state;
} ilo_indexed_state_t;

typedef enum {
  REF_WRITE,
  REF_COMMIT,
  REF_READ_OPEN,
  REF_READ_CHECK,
  REF_READ_CLOSE,
  REF_POISON,
  REF_RESET
} ilo_ref_op_e;

typedef struct {
  ilo_ref_op_e     op;
  longint unsigned line;
  line_data_t      data;
  line_strb_t      strb;
  bit              poisoned;
  longint unsigned cycle;
  int unsigned     index;
  int unsigned     min_index;
  int unsigned     max_index;
} ilo_ref_step_t;

typedef struct {
  bit              ok;
  int unsigned     index;
  int unsigned     low;
  int unsigned     high;
  string           why;
} ilo_ref_result_t;

// Everything the model knows about one line. Writes are numbered from 1 in W
// order. base holds the candidate contents after the first `folded` writes
// (one value, unless a controller reset left it open), hist the writes after
// that which some open or future read may or may not see.
class ilo_line_rec;
  ilo_line_state_t    base[$];
  ilo_write_visit_t   hist[$];
  int unsigned        folded = 0;
  int unsigned        committed = 0;
  int unsigned        seen = 0;
  int unsigned        open_min[$];
  ilo_indexed_state_t reset_alt[$];

  function new();
    base.push_back('0);
  endfunction

  function int unsigned total();
    return folded + hist.size();
  endfunction
endclass

class ilo_ref_model;
  ilo_line_rec     lines[longint unsigned];
  // A controller reset may lose posted writes that have not reached the stack.
  // Keep the older contents of such lines when a test will reset under traffic.
  bit              track_reset = 0;

  // Error status as seen from AXI
  int unsigned     writes = 0;
  int unsigned     reads = 0;
  int unsigned     poisoned_reads = 0;

  static function ilo_line_state_t apply(ilo_line_state_t state, ilo_write_visit_t visit);
    ilo_line_state_t next = state;
    if (&visit.strb) begin
      next.poisoned = 1'b0;
      next.data     = visit.data;
    end else if (!state.poisoned) begin
      for (int b = 0; b < AXI_STRB_W; b++) if (visit.strb[b]) next.data[8*b+:8] = visit.data[8*b+:8];
    end
    return next;
  endfunction

  static function void add_unique(ref ilo_line_state_t set[$], input ilo_line_state_t state);
    foreach (set[i]) if (set[i] == state) return;
    set.push_back(state);
  endfunction

  function ilo_line_rec rec(longint unsigned line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  // The single-step function: one operation on the memory state
  function ilo_ref_result_t step(ilo_ref_step_t s);
    ilo_ref_result_t result;
    ilo_line_rec     r;
    result.ok = 1;
    case (s.op)
      REF_WRITE: begin
        ilo_write_visit_t visit;
        r               = rec(s.line);
        visit.data      = s.data;
        visit.strb      = s.strb;
        visit.end_cycle = s.cycle;
        r.hist.push_back(visit);
        result.index = r.total();
        writes++;
      end
      REF_COMMIT: begin
        r = rec(s.line);
        if (s.index > r.committed) r.committed = s.index;
        fold(r);
      end
      REF_READ_OPEN: begin
        r = rec(s.line);
        result.index = r.committed;
        r.open_min.push_back(r.committed);
      end
      REF_READ_CHECK: result = check(s);
      REF_READ_CLOSE: begin
        r = rec(s.line);
        foreach (r.open_min[i]) begin
          if (r.open_min[i] == s.min_index) begin
            r.open_min.delete(i);
            break;
          end
        end
        if (s.index > r.seen) r.seen = s.index;
        reads++;
        if (s.poisoned) poisoned_reads++;
        fold(r);
      end
      REF_POISON: begin
        r = rec(s.line);
        if (r.hist.size() != 0 || r.open_min.size() != 0) begin
          result.ok  = 0;
          result.why = "line poisoned while accesses to it are open";
        end else begin
          foreach (r.base[i]) r.base[i].poisoned = 1'b1;
        end
      end
      REF_RESET: reset_all();
      default: begin
        result.ok  = 0;
        result.why = "unknown operation";
      end
    endcase
    return result;
  endfunction

  // Window of a read visit: it must see every write up to min_index and none
  // that ended on W at or after its first R beat.
  function int unsigned visible_before(longint unsigned line, longint unsigned cycle);
    ilo_line_rec r = rec(line);
    int unsigned count = r.folded;
    foreach (r.hist[i]) begin
      if (r.hist[i].end_cycle >= cycle) break;
      count++;
    end
    return count;
  endfunction

  // Every state the read may return, with the number of writes it reflects
  function void candidates(longint unsigned line, int unsigned low, int unsigned high,
                           ref ilo_indexed_state_t out[$]);
    ilo_line_rec r = rec(line);
    out.delete();
    foreach (r.base[b]) begin
      ilo_line_state_t state = r.base[b];
      for (int unsigned k = r.folded; k <= high; k++) begin
        if (k >= low) out.push_back('{index: k, state: state});
        if (k < r.total() && k < high) state = apply(state, r.hist[k-r.folded]);
      end
    end
  endfunction

  // Check one beat of a read visit; index returns the lowest matching write count
  function ilo_ref_result_t check(ilo_ref_step_t s);
    ilo_ref_result_t    result;
    ilo_indexed_state_t options[$];
    line_data_t         mask;
    bit                 found = 0;
    result.ok   = 0;
    result.low  = s.min_index;
    result.high = s.max_index;
    if (s.min_index > s.max_index) begin
      result.why = $sformatf("window empty: must see %0d writes, only %0d could be enqueued",
                             s.min_index, s.max_index);
      return result;
    end
    candidates(s.line, s.min_index, s.max_index, options);
    for (int b = 0; b < AXI_STRB_W; b++) mask[8*b+:8] = {8{s.strb[b]}};
    foreach (options[i]) begin
      if (s.poisoned ? options[i].state.poisoned
                     : (!options[i].state.poisoned && ((options[i].state.data ^ s.data) & mask) == '0)) begin
        if (!found || options[i].index < result.index) result.index = options[i].index;
        found = 1;
      end
    end
    result.ok = found;
    if (!found) begin
      result.why = $sformatf("%s matches none of %0d allowed states (writes %0d..%0d)",
                             s.poisoned ? "SLVERR" : "data", options.size(), s.min_index, s.max_index);
    end
    return result;
  endfunction

  // Expected contents for printing: the newest allowed state
  function ilo_line_state_t newest(longint unsigned line, int unsigned high);
    ilo_indexed_state_t options[$];
    ilo_line_rec r = rec(line);
    candidates(line, r.folded, high, options);
    return options[options.size()-1].state;
  endfunction

  // Fold writes that every open and future read must see into the base
  function void fold(ilo_line_rec r);
    int unsigned limit = r.committed;
    foreach (r.open_min[i]) if (r.open_min[i] < limit) limit = r.open_min[i];
    if (r.seen > r.folded) r.reset_alt.delete();
    while (r.folded < limit && r.hist.size() > 0) begin
      ilo_line_state_t next[$];
      if (track_reset && r.folded >= r.seen) begin
        foreach (r.base[i]) r.reset_alt.push_back('{index: r.folded, state: r.base[i]});
      end
      foreach (r.base[i]) add_unique(next, apply(r.base[i], r.hist[0]));
      r.base = next;
      void'(r.hist.pop_front());
      r.folded++;
    end
  endfunction

  // After a controller reset any posted write that a read has not shown to be
  // in the stack may be lost, so the line may hold any state from there on.
  function void reset_all();
    foreach (lines[line]) begin
      ilo_line_rec        r = lines[line];
      ilo_line_state_t    next[$];
      ilo_indexed_state_t options[$];
      foreach (r.reset_alt[i]) if (r.reset_alt[i].index >= r.seen) add_unique(next, r.reset_alt[i].state);
      candidates(line, r.seen > r.folded ? r.seen : r.folded, r.total(), options);
      foreach (options[i]) add_unique(next, options[i].state);
      r.base = next;
      r.folded = r.total();
      r.hist.delete();
      r.committed = r.folded;
      r.seen = r.folded;
      r.open_min.delete();
      r.reset_alt.delete();
    end
  endfunction

  function int unsigned open_lines();
    int unsigned count = 0;
    foreach (lines[line]) if (lines[line].open_min.size() != 0) count++;
    return count;
  endfunction
endclass
