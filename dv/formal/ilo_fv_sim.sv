// Random stimulus for the formal harnesses, which runs their properties as
// concurrent assertions in simulation
module ilo_fv_sim;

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
  endtask

  initial begin
    int unsigned seed;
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
        #0.1;
        drive();
        @(posedge clk);
        #0.5;
        rst_n = 1'b1;
      end
    end
    $display("PASS ilo_fv_sim %0d cycles", Cycles);
    $finish;
  end

endmodule
