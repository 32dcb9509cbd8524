// APB4 master bus-functional model

import ilo_pkg::*;

interface ilo_apb_if (
    input logic clk_i
);
  import ilo_pkg::*;

  apb_req_t req;
  apb_rsp_t rsp;

  clocking cb @(posedge clk_i);
    default input #1step output #0.2;
    input rsp;
    output req;
  endclocking
endinterface

class ilo_apb_master;
  virtual ilo_apb_if vif;
  // Above the 257-cycle limit of a held locked write
  int unsigned       timeout = 300;
  int unsigned       errors = 0;

  // Wait states of the last transfer and the most seen since cleared
  int unsigned       last_wait = 0;
  int unsigned       max_wait = 0;

  function new(virtual ilo_apb_if vif);
    this.vif = vif;
  endfunction

  task automatic idle();
    vif.cb.req <= '0;
  endtask

  // One transfer: setup phase, then access phase until PREADY
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                          output logic [APB_DATA_W-1:0] rdata, output bit slverr);
    apb_req_t    req = '0;
    int unsigned waited = 0;
    req.psel   = 1'b1;
    req.pwrite = write;
    req.paddr  = addr;
    req.pwdata = write ? wdata : '0;
    req.pstrb  = write ? strb : '0;
    @(vif.cb);
    vif.cb.req <= req;
    @(vif.cb);
    req.penable = 1'b1;
    vif.cb.req <= req;
    do begin
      @(vif.cb);
      waited++;
    end while (vif.cb.rsp.pready !== 1'b1 && waited < timeout);
    if (vif.cb.rsp.pready !== 1'b1) begin
      errors++;
      $display("ERROR apb: no PREADY within %0d cycles at 0x%03h", timeout, addr);
    end
    last_wait = waited - 1;
    if (last_wait > max_wait) max_wait = last_wait;
    rdata  = vif.cb.rsp.prdata;
    slverr = vif.cb.rsp.pslverr;
    vif.cb.req <= '0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output bit slverr);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output bit slverr);
    transfer(1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  // Write that must succeed
  task automatic write_ok(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) begin
      errors++;
      $display("ERROR apb: write of 0x%08h to 0x%03h answered PSLVERR", data, addr);
    end
  endtask

  task automatic write_strb(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                            input logic [3:0] strb, output bit slverr);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read_ok(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) begin
      errors++;
      $display("ERROR apb: read of 0x%03h answered PSLVERR", addr);
    end
  endtask
endclass
