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
  REF_ALTER,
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
      // The stack holds a pattern that decodes to other data (a miscorrection
      // that the code allows), or that decodes uncorrectable
      REF_ALTER: begin
        r = rec(s.line);
        if (r.hist.size() != 0 || r.open_min.size() != 0) begin
          result.ok  = 0;
          result.why = "line altered while accesses to it are open";
        end else begin
          r.base.delete();
          r.base.push_back('{poisoned: s.poisoned, data: s.data});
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

// RS(36,32) over GF(2^8) as the interface specification defines it, for
// expected values in the testbench. Bounded-distance decoding by search:
// every single position, then every pair solved from S0 and S1 and checked
// against S2 and S3. A syndrome has at most one pattern of weight two or
// less, so the first hit is the decoding.
typedef enum int {
  RS_CLEAN,
  RS_CORRECTED,
  RS_UNCORRECTABLE
} ilo_rs_status_e;

class ilo_rs_ref;
  static symbol_t gf_exp[512];
  static int      gf_log[256];
  static bit      ready = 0;

  static function void init();
    int unsigned value = 1;
    if (ready) return;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i]     = symbol_t'(value);
      gf_exp[i+255] = symbol_t'(value);
      gf_log[value] = i;
      value <<= 1;
      if (value & 32'h100) value ^= 32'h11D;
    end
    gf_exp[510] = gf_exp[0];
    gf_exp[511] = gf_exp[1];
    gf_log[0]   = 0;
    ready       = 1;
  endfunction

  static function symbol_t mul(symbol_t a, symbol_t b);
    if (a == 0 || b == 0) return 8'h00;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  static function symbol_t div(symbol_t a, symbol_t b);
    if (a == 0) return 8'h00;
    return gf_exp[(gf_log[a] + 255 - gf_log[b]) % 255];
  endfunction

  // Locator of symbol i raised to the power j
  static function symbol_t loc(int i, int j);
    return gf_exp[(j * (RS_N - 1 - i)) % 255];
  endfunction

  static function symbol_t get(line_data_t data, check_t check, int cw, int i);
    if (i < RS_K) return data[8*(RS_K*cw+i)+:8];
    return check[8*(RS_CHECK*cw+i-RS_K)+:8];
  endfunction

  static function void put(ref line_data_t data, ref check_t check, input int cw, input int i, input symbol_t value);
    if (i < RS_K) data[8*(RS_K*cw+i)+:8] = value;
    else check[8*(RS_CHECK*cw+i-RS_K)+:8] = value;
  endfunction

  // Check symbols of codeword cw: remainder of d(x) x^4 by the generator
  // with roots alpha^0 to alpha^3, symbol i the coefficient of x^(35-i)
  static function void encode(ref line_data_t data, ref check_t check);
    symbol_t gen[5];
    init();
    gen = '{8'h01, 8'h00, 8'h00, 8'h00, 8'h00};
    for (int r = 0; r < RS_CHECK; r++) begin
      symbol_t root = gf_exp[r];
      symbol_t next[5];
      for (int k = 0; k <= RS_CHECK; k++) begin
        next[k] = (k > 0 ? gen[k-1] : 8'h00) ^ mul(gen[k], root);
      end
      gen = next;
    end
    // gen[k] is the coefficient of x^k, monic at k = 4
    for (int cw = 0; cw < NUM_CW; cw++) begin
      symbol_t rem[RS_CHECK];
      foreach (rem[k]) rem[k] = 8'h00;
      for (int i = 0; i < RS_K; i++) begin
        symbol_t feedback = get(data, check, cw, i) ^ rem[RS_CHECK-1];
        for (int k = RS_CHECK - 1; k > 0; k--) rem[k] = rem[k-1] ^ mul(feedback, gen[k]);
        rem[0] = mul(feedback, gen[0]);
      end
      // Check symbol j is the coefficient of x^(3-j)
      for (int j = 0; j < RS_CHECK; j++) put(data, check, cw, RS_K + j, rem[RS_CHECK-1-j]);
    end
  endfunction

  static function void syndromes(line_data_t data, check_t check, int cw, output symbol_t s[RS_CHECK]);
    init();
    for (int j = 0; j < RS_CHECK; j++) begin
      s[j] = 8'h00;
      for (int i = 0; i < RS_N; i++) s[j] ^= mul(get(data, check, cw, i), loc(i, j));
    end
  endfunction

  // Decode one codeword in place; mask gets bit i for every changed symbol
  static function ilo_rs_status_e decode_cw(ref line_data_t data, ref check_t check, input int cw,
                                            output logic [RS_N-1:0] mask);
    symbol_t s[RS_CHECK];
    mask = '0;
    syndromes(data, check, cw, s);
    if (s[0] == 0 && s[1] == 0 && s[2] == 0 && s[3] == 0) return RS_CLEAN;
    for (int i = 0; i < RS_N; i++) begin
      if (s[0] != 0 && s[1] == mul(s[0], loc(i, 1)) && s[2] == mul(s[0], loc(i, 2)) && s[3] == mul(s[0], loc(i, 3))) begin
        put(data, check, cw, i, get(data, check, cw, i) ^ s[0]);
        mask[i] = 1'b1;
        return RS_CORRECTED;
      end
    end
    for (int i = 0; i < RS_N; i++) begin
      for (int k = i + 1; k < RS_N; k++) begin
        symbol_t xi = loc(i, 1);
        symbol_t xk = loc(k, 1);
        symbol_t ek = div(s[1] ^ mul(s[0], xi), xi ^ xk);
        symbol_t ei = s[0] ^ ek;
        if (ei == 0 || ek == 0) continue;
        if (s[2] != (mul(ei, loc(i, 2)) ^ mul(ek, loc(k, 2)))) continue;
        if (s[3] != (mul(ei, loc(i, 3)) ^ mul(ek, loc(k, 3)))) continue;
        put(data, check, cw, i, get(data, check, cw, i) ^ ei);
        put(data, check, cw, k, get(data, check, cw, k) ^ ek);
        mask[i] = 1'b1;
        mask[k] = 1'b1;
        return RS_CORRECTED;
      end
    end
    return RS_UNCORRECTABLE;
  endfunction

  // Whole line: uncorrectable if either codeword is
  static function ilo_rs_status_e decode(ref line_data_t data, ref check_t check,
                                         output logic [NUM_CW*RS_N-1:0] mask);
    ilo_rs_status_e status = RS_CLEAN;
    for (int cw = 0; cw < NUM_CW; cw++) begin
      logic [RS_N-1:0] cw_mask;
      ilo_rs_status_e  cw_status = decode_cw(data, check, cw, cw_mask);
      mask[RS_N*cw+:RS_N] = cw_mask;
      if (cw_status > status) status = cw_status;
    end
    return status;
  endfunction

  // Symbols that differ, per codeword
  static function int unsigned weight(line_data_t data, check_t check, int cw);
    int unsigned count = 0;
    for (int i = 0; i < RS_N; i++) if (get(data, check, cw, i) != 8'h00) count++;
    return count;
  endfunction
endclass
