// Reset of the small-build netlist from all-unknown state (Icarus)

`timescale 1ns / 1ps

module ilo_netlist_reset_tb;

  // Icarus cannot read ilo_pkg, so the port widths of the small build are
  // typed in from its structs. A width that disagrees with the netlist shows
  // as a port width warning, which fails the run.
  localparam int NUM_PC = 1;
  localparam int NUM_SLOTS = 4;
  localparam int BEAT_GROUPS = 4;
  localparam int AX_W = 62;
  localparam int W_W = 577;
  localparam int B_W = 8;
  localparam int R_W = 521;
  localparam int APB_REQ_W = 54;
  localparam int APB_RSP_W = 34;
  localparam int CMD_W = 43;
  localparam int DATA_W = 581;
  localparam int ALERT_W = 3;

  // Field positions
  localparam int CMD_VALID = CMD_W - 1;
  localparam int CMD_KIND = CMD_W - 5;
  localparam int CMD_PAR = 0;
  localparam int DATA_VALID = DATA_W - 1;
  localparam int DATA_PAR = 0;
  localparam int PREADY = APB_RSP_W - 1;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 2000;
  localparam int PHY_DELAY = 5;
  localparam int ERROR_PRINT = 20;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'bx;

  always #1.25 clk = ~clk;

  // Idle inputs
  wire [NUM_PC-1:0]                 aw_valid = '0;
  wire [NUM_PC*AX_W-1:0]            aw = '0;
  wire [NUM_PC-1:0]                 w_valid = '0;
  wire [NUM_PC*W_W-1:0]             w = '0;
  wire [NUM_PC-1:0]                 b_ready = '1;
  wire [NUM_PC-1:0]                 ar_valid = '0;
  wire [NUM_PC*AX_W-1:0]            ar = '0;
  wire [NUM_PC-1:0]                 r_ready = '1;
  wire [APB_REQ_W-1:0]              apb_req = '0;
  wire [NUM_PC*DATA_W-1:0]          phy_rdata = '0;
  wire [NUM_PC*ALERT_W-1:0]         phy_alert = '0;
  wire [NUM_PC-1:0]                 phy_wpe = '0;
  reg                               phy_init_done = 1'b0;
  reg                               phy_train_ack = 1'b0;

  // Outputs
  wire [NUM_PC-1:0]                 aw_ready;
  wire [NUM_PC-1:0]                 w_ready;
  wire [NUM_PC-1:0]                 b_valid;
  wire [NUM_PC*B_W-1:0]             b;
  wire [NUM_PC-1:0]                 ar_ready;
  wire [NUM_PC-1:0]                 r_valid;
  wire [NUM_PC*R_W-1:0]             r;
  wire [APB_RSP_W-1:0]              apb_rsp;
  wire [NUM_PC*NUM_SLOTS*CMD_W-1:0] phy_cmd;
  wire [NUM_PC*DATA_W-1:0]          phy_wdata;
  wire                              phy_init_start;
  wire                              phy_train_req;
  wire                              irq;

  // The netlist is fixed to the small build and takes no parameters
  ilo_hbmc u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .axi_aw_valid_i  (aw_valid),
      .axi_aw_ready_o  (aw_ready),
      .axi_aw_i        (aw),
      .axi_w_valid_i   (w_valid),
      .axi_w_ready_o   (w_ready),
      .axi_w_i         (w),
      .axi_b_valid_o   (b_valid),
      .axi_b_ready_i   (b_ready),
      .axi_b_o         (b),
      .axi_ar_valid_i  (ar_valid),
      .axi_ar_ready_o  (ar_ready),
      .axi_ar_i        (ar),
      .axi_r_valid_o   (r_valid),
      .axi_r_ready_i   (r_ready),
      .axi_r_o         (r),
      .apb_i           (apb_req),
      .apb_o           (apb_rsp),
      .phy_cmd_o       (phy_cmd),
      .phy_wdata_o     (phy_wdata),
      .phy_rdata_i     (phy_rdata),
      .phy_alert_i     (phy_alert),
      .phy_wpe_i       (phy_wpe),
      .phy_init_start_o(phy_init_start),
      .phy_init_done_i (phy_init_done),
      .phy_train_req_o (phy_train_req),
      .phy_train_ack_i (phy_train_ack),
      .irq_o           (irq)
  );

  // PHY handshakes
  // Only a request that is exactly 1 is answered, so an unknown request
  // leaves the acknowledge low and known.
  integer init_wait = 0;
  integer train_wait = 0;

  always @(posedge clk) begin
    if (phy_init_start === 1'b1 && !phy_init_done) begin
      init_wait = init_wait + 1;
      if (init_wait >= PHY_DELAY) phy_init_done <= 1'b1;
    end else if (phy_init_start !== 1'b1) begin
      init_wait = 0;
      phy_init_done <= 1'b0;
    end
    if (phy_train_req === 1'b1 && !phy_train_ack) begin
      train_wait = train_wait + 1;
      if (train_wait >= PHY_DELAY) phy_train_ack <= 1'b1;
    end else if (phy_train_req !== 1'b1) begin
      train_wait = 0;
      phy_train_ack <= 1'b0;
    end
  end

  // Checks
  integer errors = 0;
  integer checked = 0;
  integer init_starts = 0;
  integer commands = 0;
  reg     checking = 1'b0;
  reg [CMD_W-1:0]  slot;
  reg [DATA_W-1:0] wdata;

  task automatic known(input string name, input logic [63:0] value, input int width);
    logic [63:0] mask;
    mask = (64'd1 << width) - 1;
    if (^(value & mask) === 1'bx) begin
      errors = errors + 1;
      if (errors <= ERROR_PRINT) $display("ERROR @%0d after reset: %s is %b", checked, name, value & mask);
    end
  endtask

  // Sampled half a cycle after the edge, when the outputs have settled
  always @(negedge clk) begin
    if (checking) begin
      for (int p = 0; p < NUM_PC; p++) begin
        known($sformatf("axi_aw_ready_o[%0d]", p), aw_ready[p], 1);
        known($sformatf("axi_w_ready_o[%0d]", p), w_ready[p], 1);
        known($sformatf("axi_ar_ready_o[%0d]", p), ar_ready[p], 1);
        known($sformatf("axi_b_valid_o[%0d]", p), b_valid[p], 1);
        known($sformatf("axi_r_valid_o[%0d]", p), r_valid[p], 1);
        for (int s = 0; s < NUM_SLOTS; s++) begin
          slot = phy_cmd[(p*NUM_SLOTS+s)*CMD_W+:CMD_W];
          known($sformatf("phy_cmd_o[%0d][%0d].valid", p, s), slot[CMD_VALID], 1);
          if (slot[CMD_VALID] === 1'b1) begin
            commands = commands + 1;
            known($sformatf("phy_cmd_o[%0d][%0d].cmd", p, s), slot[CMD_KIND+:4], 4);
            known($sformatf("phy_cmd_o[%0d][%0d].par", p, s), slot[CMD_PAR], 1);
          end
        end
        wdata = phy_wdata[p*DATA_W+:DATA_W];
        known($sformatf("phy_wdata_o[%0d].valid", p), wdata[DATA_VALID], 1);
        if (wdata[DATA_VALID] === 1'b1) known($sformatf("phy_wdata_o[%0d].par", p), wdata[DATA_PAR+:BEAT_GROUPS], BEAT_GROUPS);
      end
      known("apb_o.pready", apb_rsp[PREADY], 1);
      known("phy_init_start_o", phy_init_start, 1);
      known("phy_train_req_o", phy_train_req, 1);
      known("irq_o", irq, 1);
      if (phy_init_start === 1'b1) init_starts = init_starts + 1;
      checked = checked + 1;
    end
  end

  // Reset from X, then the checked cycles
  initial begin
    repeat (2) @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    checking = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    // The run must have passed through initialization, so that the command
    // slots were seen carrying commands
    $display("netlist reset: %0d cycles checked, %0d cycles of init request, %0d commands, %0d unknown outputs",
             checked, init_starts, commands, errors);
    if (init_starts == 0 || commands == 0) $display("FAIL netlist_reset: no initialization seen");
    else if (errors != 0) $display("FAIL netlist_reset: %0d unknown control outputs", errors);
    else $display("PASS netlist_reset");
    $finish;
  end

endmodule
