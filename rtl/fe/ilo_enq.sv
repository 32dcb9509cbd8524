// Enqueue arbiter: scrub first, then read and write lines in turn
`include "ilo_assert.svh"

module ilo_enq
  import ilo_pkg::*;
#(
    parameter int unsigned NUM_SID = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bank_hash_i,
    input logic fatal_i,

    // Scrub requests
    input  logic       scrub_valid_i,
    output logic       scrub_ready_o,
    input  line_addr_t scrub_line_i,

    // Read lines
    input  logic       rd_line_valid_i,
    output logic       rd_line_ready_o,
    input  line_addr_t rd_line_addr_i,
    input  rob_tag_t   rd_line_rob_i,

    // Write lines
    input  logic       wr_line_valid_i,
    output logic       wr_line_ready_o,
    input  line_addr_t wr_line_addr_i,
    input  line_data_t wr_line_data_i,
    input  line_strb_t wr_line_strb_i,

    // Scheduler enqueue port
    output enq_grant_t enq_grant_o,
    output enq_req_t   enq_o,
    input  logic       enq_rd_ready_i,
    input  logic       enq_wr_ready_i,
    input  logic       enq_scrub_ready_i,
    input  wr_tag_t    wr_free_entry_i,

    // Write buffer fill
    output logic       fill_valid_o,
    input  logic       fill_ready_i,
    output wr_tag_t    fill_entry_o,
    output line_data_t fill_data_o,
    output line_strb_t fill_strb_o
);

  logic       scrub_go;
  logic       rd_req;
  logic       wr_req;
  logic       rd_go;
  logic       wr_go;
  logic       enq_valid;
  enq_req_t   enq_d;
  enq_req_t   enq_q;
  logic       wr_first_d;
  logic       wr_first_q;
  line_addr_t line;
  dram_addr_t mapped;

  // A request competes only when its queue and, for a write, the buffer can take it
  assign scrub_go = scrub_valid_i && enq_scrub_ready_i;
  assign rd_req = rd_line_valid_i && enq_rd_ready_i;
  assign wr_req = wr_line_valid_i && enq_wr_ready_i && fill_ready_i;

  // Reads and writes take turns when both compete
  assign rd_go = !scrub_go && rd_req && !(wr_req && wr_first_q);
  assign wr_go = !scrub_go && wr_req && !(rd_req && !wr_first_q);

  always_comb begin
    wr_first_d = wr_first_q;
    if (rd_go) wr_first_d = 1'b1;
    else if (wr_go) wr_first_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wr_first_q <= 1'b0;
    else wr_first_q <= wr_first_d;
  end

  // Enqueue payload
  always_comb begin
    enq_d = '0;
    if (scrub_go) begin
      enq_d.kind = ENQ_SCRUB;
      line = scrub_line_i;
    end else if (wr_go) begin
      enq_d.kind = ENQ_WRITE;
      enq_d.full = &wr_line_strb_i;
      line = wr_line_addr_i;
    end else begin
      enq_d.kind = ENQ_READ;
      enq_d.rob = rd_line_rob_i;
      line = rd_line_addr_i;
    end
    enq_d.line = line;
    enq_d.addr = mapped;
  end

  ilo_addr_map #(
      .NUM_SID(NUM_SID)
  ) u_addr_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .line_i     (line),
      .bank_hash_i(bank_hash_i),
      .addr_o     (mapped)
  );

  // The scheduler takes a request by the grant in this cycle and reads its
  // payload from our register in the next one. The payload is loaded every
  // cycle, so the scheduler's input sees flops only, which its reduced layout
  // needs because its port budgets go by port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enq_q <= '0;
    else enq_q <= enq_d;
  end

  assign enq_o = enq_q;
  assign enq_grant_o.rd = rd_go;
  assign enq_grant_o.wr = wr_go;
  assign enq_grant_o.partial = wr_go && !(&wr_line_strb_i);
  assign enq_grant_o.scrub = scrub_go;
  assign enq_valid = scrub_go || rd_go || wr_go;
  assign scrub_ready_o = scrub_go;
  assign rd_line_ready_o = rd_go;
  assign wr_line_ready_o = wr_go;

  // The write data goes into the buffer entry that the write takes
  assign fill_valid_o = wr_go;
  assign fill_entry_o = wr_free_entry_i;
  assign fill_data_o = wr_line_data_i;
  assign fill_strb_o = wr_line_strb_i;

  `ILO_ASSERT_ONEHOT0(enq_one_source, {scrub_go, rd_go, wr_go})
  `ILO_ASSERT(enq_rd_ready, !(enq_valid && enq_d.kind == ENQ_READ) || enq_rd_ready_i)
  `ILO_ASSERT(enq_wr_ready, !(enq_valid && enq_d.kind == ENQ_WRITE) || enq_wr_ready_i)
  `ILO_ASSERT(enq_scrub_ready, !(enq_valid && enq_d.kind == ENQ_SCRUB) || enq_scrub_ready_i)
  `ILO_ASSERT(enq_grant_kind,
              enq_grant_o.rd == (enq_valid && enq_d.kind == ENQ_READ) &&
              enq_grant_o.wr == (enq_valid && enq_d.kind == ENQ_WRITE) &&
              enq_grant_o.scrub == (enq_valid && enq_d.kind == ENQ_SCRUB))
  `ILO_ASSERT(enq_grant_partial, enq_grant_o.partial == (enq_grant_o.wr && !enq_d.full))
  `ILO_ASSERT(enq_fill_ready, !fill_valid_o || fill_ready_i)
  `ILO_ASSERT(enq_scrub_first, !(scrub_valid_i && enq_scrub_ready_i) || scrub_go)
  `ILO_ASSERT(enq_rd_turn, wr_go && rd_req |=> !(rd_req && !scrub_go) || rd_go)
  `ILO_ASSERT(enq_wr_turn, rd_go && wr_req |=> !(wr_req && !scrub_go) || wr_go)
  `ILO_ASSERT_HANDSHAKE(enq_scrub_hs, scrub_valid_i, scrub_ready_o, scrub_line_i)

  // The AXI side withdraws a waiting line request when the PC turns fatal and
  // offers none after it
  `ILO_ASSERT(enq_rd_addr_hs,
              rd_line_valid_i && !rd_line_ready_o |=> fatal_i || (rd_line_valid_i && $stable
              (rd_line_addr_i)))
  `ILO_ASSERT(enq_rd_rob_hs,
              rd_line_valid_i && !rd_line_ready_o |=> fatal_i || (rd_line_valid_i && $stable
              (rd_line_rob_i)))
  `ILO_ASSERT(enq_wr_addr_hs,
              wr_line_valid_i && !wr_line_ready_o |=> fatal_i || (wr_line_valid_i && $stable
              (wr_line_addr_i)))
  `ILO_ASSERT(enq_wr_data_hs,
              wr_line_valid_i && !wr_line_ready_o |=> fatal_i || (wr_line_valid_i && $stable
              (wr_line_data_i)))
  `ILO_ASSERT(enq_wr_strb_hs,
              wr_line_valid_i && !wr_line_ready_o |=> fatal_i || (wr_line_valid_i && $stable
              (wr_line_strb_i)))
  `ILO_ASSERT(enq_no_axi_when_fatal, !(fatal_i && (rd_line_valid_i || wr_line_valid_i)))
  `ILO_ASSERT_KNOWN(enq_grant_known, enq_grant_o)

endmodule
