// Decoder and encoder testbench driven by the galois vectors
module ilo_rs_dec_tb;

  import ilo_pkg::*;
  import ilo_gf_pkg::ecc_status_e;
  import ilo_gf_pkg::line_status_t;
  import ilo_gf_pkg::ECC_CLEAN;
  import ilo_gf_pkg::ECC_CORRECTED;
  import ilo_gf_pkg::ECC_UNCORRECTABLE;
  import ilo_gf_pkg::POISON_CHECK;

  localparam int unsigned SideW = 32;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned FastLatency = 2;

  // Vector set
  typedef struct {
    int unsigned kind[NUM_CW];
    line_data_t  data_rx;
    check_t      check_rx;
    int unsigned status[NUM_CW];
    line_data_t  data_exp;
    check_t      check_exp;
    sym_mask_t   mask_exp;
  } vector_t;

  vector_t vectors     [$];
  check_t  poison_file;
  bit      poison_seen;

  // Own GF(2^8) arithmetic, independent of the RTL tables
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

  // Horner over the symbols, highest power first
  function automatic bit tb_is_codeword(line_data_t data, check_t check, int unsigned cw);
    symbol_t root = 8'h01;
    for (int unsigned j = 0; j < RS_CHECK; j++) begin
      symbol_t acc = '0;
      for (int unsigned i = 0; i < RS_N; i++)
      acc = tb_mul(acc, root) ^ tb_symbol(data, check, cw, i);
      if (acc != '0) return 1'b0;
      root = tb_mul(root, 8'h02);
    end
    return 1'b1;
  endfunction

  function automatic int unsigned tb_distance(line_data_t data_a, check_t check_a,
                                              line_data_t data_b, check_t check_b, int unsigned cw);
    int unsigned count = 0;
    for (int unsigned i = 0; i < RS_N; i++) begin
      if (tb_symbol(data_a, check_a, cw, i) != tb_symbol(data_b, check_b, cw, i)) count++;
    end
    return count;
  endfunction

  task automatic load_vectors(string path);
    int fd;
    string line;
    int unsigned count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      vector_t v;
      int items;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if (line[0] == "P") begin
        items = $sscanf(line, "P %h", poison_file);
        if (items != 1) $fatal(1, "bad poison line: %s", line);
        poison_seen = 1'b1;
        continue;
      end
      items = $sscanf(
          line,
          "V %d %d %h %h %d %d %h %h %h",
          v.kind[0],
          v.kind[1],
          v.data_rx,
          v.check_rx,
          v.status[0],
          v.status[1],
          v.data_exp,
          v.check_exp,
          v.mask_exp
      );
      if (items != 9) $fatal(1, "bad vector line: %s", line);
      vectors.push_back(v);
      count++;
    end
    $fclose(fd);
    if (count == 0) $fatal(1, "no vectors in %s", path);
    if (!poison_seen) $fatal(1, "no poison pattern in %s", path);
  endtask

  // DUT
  logic clk;
  logic rst_n;
  logic in_valid;
  line_data_t in_data;
  check_t in_check;
  logic [SideW-1:0] in_side;
  logic out_valid;
  line_data_t out_data;
  check_t out_check;
  line_status_t out_status;
  sym_mask_t out_mask;
  logic [SideW-1:0] out_side;

  ilo_rs_dec #(
      .SIDE_W(SideW)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .valid_i   (in_valid),
      .data_i    (in_data),
      .check_i   (in_check),
      .side_i    (in_side),
      .valid_o   (out_valid),
      .data_o    (out_data),
      .check_o   (out_check),
      .status_o  (out_status),
      .sym_mask_o(out_mask),
      .side_o    (out_side)
  );

  line_data_t enc_data;
  check_t enc_check;

  ilo_rs_enc u_enc (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .data_i (enc_data),
      .check_o(enc_check)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Scoreboard
  int unsigned errors;
  int unsigned expected_next;
  int unsigned checked;
  int unsigned cycle;
  int unsigned sent_cycle[int unsigned];
  int unsigned latency_hist[int unsigned];
  int unsigned outcome_count[string];
  bit checking;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: %s", msg);
  endfunction

  function automatic void check_output();
    vector_t v;
    int unsigned index;
    index = out_side;
    if (index != expected_next) begin
      fail($sformatf("output vector %0d, expected %0d (order or loss)", index, expected_next));
      expected_next = index;
    end
    expected_next++;
    if (index >= vectors.size()) begin
      fail($sformatf("output vector index %0d out of range", index));
      return;
    end
    v = vectors[index];
    latency_hist[cycle-sent_cycle[index]] = latency_hist[cycle-sent_cycle[index]] + 1;
    for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
      ecc_status_e want;
      string key;
      want = ecc_status_e'(v.status[cw]);
      key = $sformatf("kind %0d %s", v.kind[cw], want.name());
      outcome_count[key] = outcome_count[key] + 1;
      if (out_status[cw] != want) begin
        fail($sformatf(
             "vector %0d cw %0d kind %0d: status %s, expected %s",
             index,
             cw,
             v.kind[cw],
             out_status[cw].name(),
             want.name()
             ));
      end
      for (int unsigned i = 0; i < RS_N; i++) begin
        symbol_t got = tb_symbol(out_data, out_check, cw, i);
        symbol_t exp = tb_symbol(v.data_exp, v.check_exp, cw, i);
        // The check symbols of an uncorrectable codeword are not looked at
        if (i >= RS_K && want == ECC_UNCORRECTABLE) continue;
        if (got != exp) begin
          fail($sformatf("vector %0d cw %0d symbol %0d: %02h, expected %02h", index, cw, i, got, exp
               ));
        end
      end
      if (out_mask[RS_N*cw+:RS_N] != v.mask_exp[RS_N*cw+:RS_N]) begin
        fail($sformatf(
             "vector %0d cw %0d: mask %09h, expected %09h",
             index,
             cw,
             out_mask[RS_N*cw+:RS_N],
             v.mask_exp[RS_N*cw+:RS_N]
             ));
      end
      // Whatever galois says, a codeword that is not flagged must be a
      // codeword within distance two of what was read
      if (out_status[cw] != ECC_UNCORRECTABLE) begin
        if (!tb_is_codeword(out_data, out_check, cw)) begin
          fail($sformatf("vector %0d cw %0d: output is not a codeword", index, cw));
        end
        if (tb_distance(out_data, out_check, v.data_rx, v.check_rx, cw) > 2) begin
          fail($sformatf("vector %0d cw %0d: output more than two symbols away", index, cw));
        end
      end
    end
    checked++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && in_valid) sent_cycle[in_side] = cycle;
    if (rst_n && out_valid) begin
      if (!checking) fail("output valid while no vector is outstanding");
      else check_output();
    end
  end

  // Stimulus
  task automatic send_lines(int unsigned count, int unsigned gap_percent);
    expected_next = 0;
    checked = 0;
    sent_cycle.delete();
    checking = 1'b1;
    for (int unsigned index = 0; index < count; index++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_data  <= vectors[index].data_rx;
      in_check <= vectors[index].check_rx;
      in_side  <= SideW'(index);
      @(posedge clk);
    end
    in_valid <= 1'b0;
  endtask

  task automatic send_pass(int unsigned gap_percent, int unsigned pass);
    send_lines(vectors.size(), gap_percent);
    repeat (16) @(posedge clk);
    if (checked != vectors.size()) begin
      fail($sformatf("pass %0d: %0d of %0d vectors came out", pass, checked, vectors.size()));
    end
    checking = 1'b0;
  endtask

  // Encoder against every clean or corrected codeword of the set
  task automatic check_encoder();
    int unsigned tested = 0;
    foreach (vectors[index]) begin
      if (vectors[index].status[0] == 2 || vectors[index].status[1] == 2) continue;
      enc_data = vectors[index].data_exp;
      #0.1;
      if (enc_check != vectors[index].check_exp) begin
        fail($sformatf(
             "encoder: vector %0d check %016h, expected %016h",
             index,
             enc_check,
             vectors[index].check_exp
             ));
      end
      tested++;
    end
    for (int unsigned n = 0; n < 256; n++) begin
      for (int unsigned w = 0; w < AXI_DATA_W / 32; w++) enc_data[32*w+:32] = $urandom();
      #0.1;
      for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
        if (!tb_is_codeword(enc_data, enc_check, cw)) fail("encoder: random line not a codeword");
      end
    end
    $display("encoder: %0d galois codewords and 256 random lines", tested);
  endtask

  initial begin
    string path;
    int unsigned seed;
    if (!$value$plusargs("VECTORS=%s", path)) path = "dv/tests/cases/rs_vectors.txt";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);
    $display("loaded %0d vectors from %s", vectors.size(), path);

    if (poison_file != POISON_CHECK) begin
      fail($sformatf(
           "RTL poison pattern %016h differs from the vector file %016h", POISON_CHECK, poison_file
           ));
    end

    errors = 0;
    cycle = 0;
    checking = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    in_check = '0;
    in_side = '0;
    enc_data = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    check_encoder();

    // Sparse, dense and back-to-back traffic
    send_pass(60, 1);
    send_pass(20, 2);
    send_pass(0, 3);

    // Reset with lines in flight, which must never come out, then a
    // line in the first cycle after reset
    send_lines(24, 0);
    @(negedge clk);
    checking = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    send_pass(0, 4);

    $display("latency (cycles: lines):");
    foreach (latency_hist[lat]) $display("  %0d: %0d", lat, latency_hist[lat]);
    $display("outcomes per codeword over all passes:");
    foreach (outcome_count[key]) $display("  %s: %0d", key, outcome_count[key]);

    // Exactly two latencies, the fast path and four cycles more
    if (latency_hist.num() != 2 || !latency_hist.exists(
            FastLatency
        ) || !latency_hist.exists(
            FastLatency + 4
        )) begin
      fail("expected the fast path latency and four cycles more, nothing else");
    end
    if (errors != 0) begin
      $display("FAIL: ilo_rs_dec, %0d errors", errors);
      $fatal(1, "ilo_rs_dec testbench failed");
    end
    $display("PASS: ilo_rs_dec, %0d vectors in 4 passes", vectors.size());
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $fatal(1, "FAIL: watchdog expired");
  end

endmodule
