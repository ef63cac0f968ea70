// AXI4-Lite subordinate that turns each access into one register-bus cycle.
module gsk_host_axil #(
    parameter type axil_req_t = gsk_pkg::gsk_axil_req_t,
    parameter type axil_rsp_t = gsk_pkg::gsk_axil_rsp_t,
    localparam int unsigned AddrW = gsk_pkg::AxilAddrW,
    localparam int unsigned DataW = gsk_pkg::AxilDataW,
    localparam int unsigned StrbW = DataW / 8
) (
    input  logic                  clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Protection bits are not decoded.
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t             axil_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t             axil_rsp_o,
    // register bus
    output logic                  wr_valid_o,
    output logic      [AddrW-1:0] wr_addr_o,
    output logic      [DataW-1:0] wr_data_o,
    output logic      [StrbW-1:0] wr_strb_o,
    input  logic                  wr_hit_i,
    output logic      [AddrW-1:0] rd_addr_o,
    input  logic      [DataW-1:0] rd_data_i,
    input  logic                  rd_hit_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // STATE
  // Every ready is a flop that resets low, so nothing is taken in reset or on the first edge.
  logic             aw_ready_q;
  logic             w_ready_q;
  logic             ar_ready_q;
  logic             aw_held_q;
  logic             w_held_q;
  logic [AddrW-1:2] aw_word_q;  // word address of a held write
  logic [DataW-1:0] w_data_q;
  logic [StrbW-1:0] w_strb_q;
  logic             bvalid_q;
  logic [      1:0] bresp_q;
  logic             rvalid_q;
  logic [      1:0] rresp_q;
  logic [DataW-1:0] rdata_q;

  // WRITE PAIRING
  // An address or data beat that arrives alone waits in its holding register for the other
  // half, and the write is taken on the edge that completes the pair.
  logic             aw_fire;
  logic             w_fire;
  logic             aw_have;
  logic             w_have;
  logic             write_take;
  logic             aw_held_d;
  logic             w_held_d;
  logic             bvalid_d;

  assign aw_fire    = axil_req_i.aw_valid && aw_ready_q;
  assign w_fire     = axil_req_i.w_valid && w_ready_q;
  assign aw_have    = aw_held_q || aw_fire;
  assign w_have     = w_held_q || w_fire;
  assign write_take = aw_have && w_have;

  assign aw_held_d  = aw_have && !write_take;
  assign w_held_d   = w_have && !write_take;
  assign bvalid_d   = write_take || (bvalid_q && !axil_req_i.b_ready);

  // READ
  logic read_take;
  logic rvalid_d;

  assign read_take  = axil_req_i.ar_valid && ar_ready_q;
  assign rvalid_d   = read_take || (rvalid_q && !axil_req_i.r_ready);

  // BUS
  // Registers are decoded by word, and the strobes pick the bytes.
  assign wr_valid_o = write_take;
  assign wr_addr_o  = {(aw_held_q ? aw_word_q : axil_req_i.aw_addr[AddrW-1:2]), 2'b00};
  assign wr_data_o  = w_held_q ? w_data_q : axil_req_i.w_data;
  assign wr_strb_o  = w_held_q ? w_strb_q : axil_req_i.w_strb;
  assign rd_addr_o  = {axil_req_i.ar_addr[AddrW-1:2], 2'b00};

  // HANDSHAKES AND RESPONSES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      ar_ready_q <= 1'b0;
      aw_held_q  <= 1'b0;
      w_held_q   <= 1'b0;
      bvalid_q   <= 1'b0;
      bresp_q    <= RespOkay;
      rvalid_q   <= 1'b0;
      rresp_q    <= RespOkay;
      rdata_q    <= '0;
    end else begin
      aw_ready_q <= !bvalid_d && !aw_held_d;
      w_ready_q  <= !bvalid_d && !w_held_d;
      ar_ready_q <= !rvalid_d;
      aw_held_q  <= aw_held_d;
      w_held_q   <= w_held_d;
      bvalid_q   <= bvalid_d;
      rvalid_q   <= rvalid_d;

      if (write_take) bresp_q <= wr_hit_i ? RespOkay : RespSlverr;

      // RDATA reads 0 outside a response.
      if (read_take) begin
        rresp_q <= rd_hit_i ? RespOkay : RespSlverr;
        rdata_q <= rd_hit_i ? rd_data_i : '0;
      end else if (!rvalid_d) begin
        rdata_q <= '0;
      end
    end
  end

  // Holding registers carry no reset, as the held flags guard them.
  always_ff @(posedge clk_i) begin
    if (aw_fire) aw_word_q <= axil_req_i.aw_addr[AddrW-1:2];
    if (w_fire) begin
      w_data_q <= axil_req_i.w_data;
      w_strb_q <= axil_req_i.w_strb;
    end
  end

  always_comb begin
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = aw_ready_q;
    axil_rsp_o.w_ready  = w_ready_q;
    axil_rsp_o.b_valid  = bvalid_q;
    axil_rsp_o.b_resp   = bresp_q;
    axil_rsp_o.ar_ready = ar_ready_q;
    axil_rsp_o.r_valid  = rvalid_q;
    axil_rsp_o.r_resp   = rresp_q;
    axil_rsp_o.r_data   = rdata_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  aw_ready_rule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> aw_ready_q == (!bvalid_q && !aw_held_q));

  w_ready_rule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> w_ready_q == (!bvalid_q && !w_held_q));

  ar_ready_rule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> ar_ready_q == !rvalid_q);

  one_side_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(aw_held_q && w_held_q));

  one_write_at_a_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_take |-> !bvalid_q);

  b_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid_q && !axil_req_i.b_ready |=> bvalid_q && $stable(
      bresp_q
  ));

  r_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid_q && !axil_req_i.r_ready |=> rvalid_q && $stable(
      rdata_q
  ) && $stable(
      rresp_q
  ));

  rdata_idle_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rvalid_q |-> rdata_q == '0);
`endif

endmodule
