// SECDED-protected candidate-buffer array and its shared port.
module gsk_cand_mem #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type buf_req_t = gsk_pkg::gsk_buf_rd_req_t,
    parameter type buf_rsp_t = gsk_pkg::gsk_buf_rd_rsp_t,
    parameter int unsigned ScrubIntervalW = 16,
    localparam int unsigned AddrW = gsk_pkg::cfg_buf_addr_w(Cfg)
) (
    input  logic                             clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // stream writes
    input  logic                             wr_valid_i,
    output logic                             wr_ready_o,
    input  logic     [            AddrW-1:0] wr_addr_i,
    input  logic     [gsk_pkg::BufDataW-1:0] wr_data_i,
    input  logic                             wr_commit_i,
    output logic                             commit_done_o,
    // rate-recovery reads
    input  logic                             buf_req_valid_i,
    output logic                             buf_req_ready_o,
    input  buf_req_t                         buf_req_i,
    output logic                             buf_rsp_valid_o,
    output buf_rsp_t                         buf_rsp_o,
    // maintenance
    input  logic                             scrub_enable_i,
    input  logic     [   ScrubIntervalW-1:0] scrub_interval_i,
    input  logic                             ecc_inject_single_i,
    input  logic                             ecc_inject_double_i,
    input  logic     [                  6:0] ecc_inject_bit_i,
    output logic                             ecc_inject_done_o,
    output logic                             fill_done_o,
    output logic                             corrected_o,
    output logic                             uncorrectable_o,
    output logic     [            AddrW-1:0] uncorrectable_addr_o,
    output logic                             scrub_wrap_o
);

  import gsk_pkg::*;

  // The write queue fill count is not needed, so that pin is left open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned Words = Cfg.BufWords;
  localparam int unsigned WriteDepth = 4;
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Words - 1);

  typedef struct packed {
    logic [AddrW-1:0]    addr;
    logic [BufWordW-1:0] word;
    logic                commit;
  } write_entry_t;

  // WRITE QUEUE
  write_entry_t                 write_in;
  write_entry_t                 write_head;
  logic                         write_valid;
  logic                         write_pop;
  logic         [BufCheckW-1:0] write_check;

  gsk_secded_enc #(
      .DataW(BufDataW)
  ) u_write_enc (
      .data_i (wr_data_i),
      .check_o(write_check)
  );

  assign write_in = '{addr: wr_addr_i, word: {write_check, wr_data_i}, commit: wr_commit_i};

  gsk_fifo #(
      .data_t(write_entry_t),
      .Depth (WriteDepth)
  ) u_write_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_valid_i),
      .in_ready_o (wr_ready_o),
      .in_data_i  (write_in),
      .out_valid_o(write_valid),
      .out_ready_i(write_pop),
      .out_data_o (write_head),
      .count_o    (  /* unused */)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ZERO FILL
  // An all-zero word is a valid SECDED codeword, so the fill writes plain zeros.
  logic             fill_active_q;
  logic [AddrW-1:0] fill_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b1;
      fill_addr_q   <= '0;
    end else if (fill_active_q) begin
      fill_addr_q <= fill_addr_q + 1'b1;
      if (fill_addr_q == LastAddr) fill_active_q <= 1'b0;
    end
  end

  assign fill_done_o = !fill_active_q;

  // SCRUBBER
  logic             port_idle;
  logic             scrub_due;
  logic [AddrW-1:0] scrub_addr;
  logic             scrub_issue;
  logic             scrub_pending;
  logic [AddrW-1:0] scrub_addr_q;
  logic             scrub_hit_q;
  logic             write_hit;
  logic             fix_valid_q;
  logic             fix_write;
  logic             scrub_wrap;
  logic             scrub_wrap_q;

  gsk_scrubber #(
      .Words    (Words),
      .IntervalW(ScrubIntervalW)
  ) u_scrubber (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (scrub_enable_i),
      .interval_i(scrub_interval_i),
      .idle_i    (port_idle),
      .due_o     (scrub_due),
      .addr_o    (scrub_addr),
      .issue_i   (scrub_issue),
      .wrap_o    (scrub_wrap)
  );

  // The pass pulse leaves through a flop, because the issue depends on the read request port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scrub_wrap_q <= 1'b0;
    else scrub_wrap_q <= scrub_wrap;
  end

  assign scrub_wrap_o = scrub_wrap_q;

  // PORT ARBITRATION
  // Scrub reads and write-backs only take cycles that no stream write or read wants. A stream
  // write to the word under scrub is never held back. It cancels the write-back instead, so
  // older corrected data never lands on top of it.
  logic [AddrW-1:0] read_addr;
  logic [      1:0] arb_req;
  logic [      1:0] arb_gnt;
  logic             read_grant;
  logic             any_request;

  assign read_addr   = AddrW'(buf_req_i.addr);
  assign any_request = write_valid || buf_req_valid_i;
  assign port_idle   = !fill_active_q && !any_request;
  assign arb_req[0]  = write_valid && !fill_active_q;
  assign arb_req[1]  = buf_req_valid_i && !fill_active_q;

  gsk_rr_arb #(
      .NumReq(2)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .gnt_o    (arb_gnt),
      .advance_i(1'b1)
  );

  assign write_pop       = arb_gnt[0];
  assign read_grant      = arb_gnt[1];
  assign buf_req_ready_o = read_grant;
  assign commit_done_o   = write_pop && write_head.commit;
  assign write_hit       = write_pop && (write_head.addr == scrub_addr_q);
  assign fix_write       = fix_valid_q && port_idle;
  assign scrub_issue     = scrub_due && port_idle && !scrub_pending;

  // ERROR INJECTION
  // A request waits for the next stream word. The host drops its request bits one cycle after
  // done, so a request still present in the done cycle is not taken a second time.
  logic                inject_single_q;
  logic                inject_double_q;
  logic                inject_now;
  logic [         7:0] inject_next_bit;
  logic [BufWordW-1:0] inject_mask;

  assign inject_now = write_pop && (inject_single_q || inject_double_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_single_q <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_now) begin
      inject_single_q <= 1'b0;
      inject_double_q <= 1'b0;
    end else begin
      if (ecc_inject_single_i) inject_single_q <= 1'b1;
      if (ecc_inject_double_i) inject_double_q <= 1'b1;
    end
  end

  // The second bit of a double injection at the top check bit wraps to data bit 0. Positions
  // past the word flip nothing.
  assign inject_next_bit = (ecc_inject_bit_i == 7'(BufWordW - 1)) ? '0 : 8'(ecc_inject_bit_i) + 1'b1;

  always_comb begin
    inject_mask = '0;
    if (inject_single_q || inject_double_q) inject_mask = BufWordW'(1) << ecc_inject_bit_i;
    if (inject_double_q) inject_mask = inject_mask | (BufWordW'(1) << inject_next_bit);
  end

  assign ecc_inject_done_o = inject_now;

  // RAM ACCESS
  logic [ BufDataW-1:0] fix_data_q;
  logic [BufCheckW-1:0] fix_check;
  logic                 ram_req;
  logic                 ram_we;
  logic [    AddrW-1:0] ram_addr;
  logic [ BufWordW-1:0] ram_wdata;
  logic [ BufWordW-1:0] ram_rdata;

  gsk_secded_enc #(
      .DataW(BufDataW)
  ) u_fix_enc (
      .data_i (fix_data_q),
      .check_o(fix_check)
  );

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = scrub_addr;
    ram_wdata = '0;
    if (fill_active_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = fill_addr_q;
    end else if (fix_write) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = scrub_addr_q;
      ram_wdata = {fix_check, fix_data_q};
    end else if (write_pop) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = write_head.addr;
      ram_wdata = write_head.word ^ inject_mask;
    end else if (read_grant) begin
      ram_req  = 1'b1;
      ram_addr = read_addr;
    end else if (scrub_issue) begin
      ram_req = 1'b1;
    end
  end

  gsk_ram_1rw #(
      .Words(Words),
      .Width(BufWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // READ PIPELINE
  logic                read_valid_q1;
  logic                read_scrub_q1;
  logic                read_valid_q2;
  logic                read_scrub_q2;
  logic [BufWordW-1:0] read_word_q2;
  logic [   AddrW-1:0] read_addr_q1;
  logic [   AddrW-1:0] read_addr_q2;
  logic [BufDataW-1:0] decoded_data;
  logic                decoded_corrected;
  logic                decoded_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q1 <= 1'b0;
      read_scrub_q1 <= 1'b0;
      read_valid_q2 <= 1'b0;
      read_scrub_q2 <= 1'b0;
    end else begin
      read_valid_q1 <= read_grant || scrub_issue;
      read_scrub_q1 <= scrub_issue;
      read_valid_q2 <= read_valid_q1;
      read_scrub_q2 <= read_scrub_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    read_addr_q1 <= ram_addr;
    read_addr_q2 <= read_addr_q1;
    if (read_valid_q1) read_word_q2 <= ram_rdata;
  end

  gsk_secded_dec #(
      .DataW(BufDataW)
  ) u_dec (
      .data_i         (read_word_q2[BufDataW-1:0]),
      .check_i        (read_word_q2[BufWordW-1-:BufCheckW]),
      .data_o         (decoded_data),
      .corrected_o    (decoded_corrected),
      .uncorrectable_o(decoded_uncorrectable)
  );

  // RESPONSES AND SCRUB WRITE-BACK
  logic                rsp_valid_q;
  logic                rsp_uncorrectable_q;
  logic [BufDataW-1:0] rsp_data_q;
  logic                corrected_q;
  logic                uncorrectable_q;
  logic [   AddrW-1:0] uncorrectable_addr_q;
  logic                scrub_result;

  assign scrub_result  = read_valid_q2 && read_scrub_q2;
  assign scrub_pending = read_scrub_q1 || read_scrub_q2 || fix_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q     <= 1'b0;
      corrected_q     <= 1'b0;
      uncorrectable_q <= 1'b0;
      fix_valid_q     <= 1'b0;
      scrub_hit_q     <= 1'b0;
    end else begin
      rsp_valid_q     <= read_valid_q2 && !read_scrub_q2;
      corrected_q     <= read_valid_q2 && decoded_corrected;
      uncorrectable_q <= read_valid_q2 && decoded_uncorrectable;

      if (scrub_issue) scrub_hit_q <= 1'b0;
      else if (write_hit) scrub_hit_q <= 1'b1;

      if (scrub_result) fix_valid_q <= decoded_corrected && !scrub_hit_q && !write_hit;
      else if (fix_write || write_hit) fix_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_data_q           <= decoded_data;
    rsp_uncorrectable_q  <= decoded_uncorrectable;
    uncorrectable_addr_q <= read_addr_q2;
    if (scrub_result) fix_data_q <= decoded_data;
    if (scrub_issue) scrub_addr_q <= scrub_addr;
  end

  always_comb begin
    buf_rsp_o               = '0;
    buf_rsp_o.data          = rsp_data_q;
    buf_rsp_o.uncorrectable = rsp_uncorrectable_q;
  end

  assign buf_rsp_valid_o      = rsp_valid_q;
  assign corrected_o          = corrected_q;
  assign uncorrectable_o      = uncorrectable_q;
  assign uncorrectable_addr_o = uncorrectable_addr_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  read_address_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_req_valid_i |-> 32'(buf_req_i.addr) < Words);

  no_request_during_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_active_q |-> !wr_valid_i);

  one_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fill_active_q, fix_write, write_pop, read_grant, scrub_issue}
  ));

  scrub_on_idle_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_issue || fix_write |-> !write_valid && !buf_req_valid_i);

  stream_write_never_waits_on_scrub_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid && !fill_active_q && !buf_req_valid_i |-> write_pop);

  one_scrub_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_issue |-> !scrub_pending);

  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_req_valid_i && !buf_req_ready_o |=> buf_req_valid_i && $stable(
      buf_req_i
  ));
`endif

endmodule
