// AXI4-Lite subordinate that turns each access into one register-bus cycle.
module gsk_host_axil #(
    parameter type axil_req_t = gsk_pkg::gsk_axil_req_t,
    parameter type axil_rsp_t = gsk_pkg::gsk_axil_rsp_t,
    localparam int unsigned AddrW = gsk_pkg::AxilAddrW,
    localparam int unsigned DataW = gsk_pkg::AxilDataW
) (
    input  logic                    clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Protection bits are not decoded.
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t               axil_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t               axil_rsp_o,
    // register bus
    output logic                    wr_valid_o,
    output logic      [  AddrW-1:0] wr_addr_o,
    output logic      [  DataW-1:0] wr_data_o,
    output logic      [DataW/8-1:0] wr_strb_o,
    input  logic                    wr_hit_i,
    output logic      [  AddrW-1:0] rd_addr_o,
    input  logic      [  DataW-1:0] rd_data_i,
    input  logic                    rd_hit_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // STATE
  // The ready outputs stay low until the first edge after reset, so nothing is taken in reset.
  logic             alive_q;
  logic             bvalid_q;
  logic [      1:0] bresp_q;
  logic             rvalid_q;
  logic [      1:0] rresp_q;
  logic [DataW-1:0] rdata_q;
  logic             write_take;
  logic             read_take;

  assign write_take = alive_q && !bvalid_q && axil_req_i.aw_valid && axil_req_i.w_valid;
  assign read_take  = alive_q && !rvalid_q && axil_req_i.ar_valid;

  // BUS
  assign wr_valid_o = write_take;
  // Registers are decoded by word, and the strobes pick the bytes.
  assign wr_addr_o  = {axil_req_i.aw_addr[AddrW-1:2], 2'b00};
  assign wr_data_o  = axil_req_i.w_data;
  assign wr_strb_o  = axil_req_i.w_strb;
  assign rd_addr_o  = {axil_req_i.ar_addr[AddrW-1:2], 2'b00};

  // RESPONSES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q  <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
      rvalid_q <= 1'b0;
      rresp_q  <= RespOkay;
    end else begin
      alive_q <= 1'b1;
      if (write_take) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_hit_i ? RespOkay : RespSlverr;
      end else if (axil_req_i.b_ready) begin
        bvalid_q <= 1'b0;
      end
      if (read_take) begin
        rvalid_q <= 1'b1;
        rresp_q  <= rd_hit_i ? RespOkay : RespSlverr;
      end else if (axil_req_i.r_ready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_take) rdata_q <= rd_hit_i ? rd_data_i : '0;
  end

  always_comb begin
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = write_take;
    axil_rsp_o.w_ready  = write_take;
    axil_rsp_o.b_valid  = bvalid_q;
    axil_rsp_o.b_resp   = bresp_q;
    axil_rsp_o.ar_ready = read_take;
    axil_rsp_o.r_valid  = rvalid_q;
    axil_rsp_o.r_resp   = rresp_q;
    axil_rsp_o.r_data   = rvalid_q ? rdata_q : '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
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

  no_take_first_edge_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alive_q |-> !write_take && !read_take);
`endif

endmodule
