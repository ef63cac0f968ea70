// Write side of the DMA engine.
module gsk_dma_wr #(
    // The DMA engine is the same in both builds.
    /* verilator lint_off UNUSEDPARAM */
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    /* verilator lint_on UNUSEDPARAM */
    parameter type axi_req_t = gsk_pkg::gsk_axi_req_t,
    parameter type axi_rsp_t = gsk_pkg::gsk_axi_rsp_t,
    parameter type dma_req_t = gsk_pkg::gsk_dma_req_t,
    parameter type dma_rsp_t = gsk_pkg::gsk_dma_rsp_t,
    parameter int unsigned NumClients = gsk_pkg::NumDmaClients
) (
    input  logic     clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  dma_req_t dma_req_i[NumClients],
    output dma_rsp_t dma_rsp_o[NumClients],
    output axi_req_t axi_req_o,
    // The write side uses the AW, W and B fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_rsp_t axi_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  import gsk_pkg::*;

  // The FIFO fill counts are not needed, so those pins are left open.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned MaxWrites = 8;  // bursts between AW and B
  localparam int unsigned RspDepth = 2;
  localparam int unsigned ClientW = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int unsigned BeatBytesLog2 = $clog2(AxiStrbW);
  localparam int unsigned PageBytesLog2 = 12;
  localparam int unsigned PageBeatsW = PageBytesLog2 - BeatBytesLog2;
  localparam int unsigned BurstLenW = $clog2(AxiMaxBurst);
  localparam logic [2:0] BeatSize = 3'(BeatBytesLog2);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [AxiIdW-1:0] WriteId = '0;  // one ID keeps B responses in issue order
  localparam logic [DmaBeatsW-1:0] MaxBurstBeats = DmaBeatsW'(AxiMaxBurst);
  localparam logic [DmaBeatsW-1:0] PageBeats = DmaBeatsW'(1 << PageBeatsW);

  typedef struct packed {
    logic [ClientW-1:0]   client;
    logic [BurstLenW-1:0] len;
    logic                 last;    // final burst of the request
  } w_route_t;

  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [DmaTagW-1:0] tag;
    logic               last;    // final burst of the request
  } b_track_t;

  // RESET RELEASE
  // Commands are taken only from the first cycle after reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // CLIENT ARBITRATION
  logic         [NumClients-1:0] cmd_request;
  logic         [NumClients-1:0] cmd_grant;
  logic                          cmd_accept;
  logic         [   ClientW-1:0] grant_client;
  gsk_dma_cmd_t                  grant_cmd;

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_in
    assign cmd_request[c] = dma_req_i[c].wr_cmd_valid;
  end

  gsk_rr_arb #(
      .NumReq(NumClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cmd_request),
      .gnt_o    (cmd_grant),
      .advance_i(cmd_accept)
  );

  always_comb begin
    grant_client = '0;
    grant_cmd    = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (cmd_grant[c]) begin
        grant_client = ClientW'(c);
        grant_cmd    = dma_req_i[c].wr_cmd;
      end
    end
  end

  // BURST SPLIT
  logic                        split_valid_q;
  logic        [ AxiAddrW-1:0] split_addr_q;
  logic        [DmaBeatsW-1:0] split_remaining_q;
  logic        [  ClientW-1:0] split_client_q;
  logic        [  DmaTagW-1:0] split_tag_q;
  logic        [DmaBeatsW-1:0] page_left;
  logic        [DmaBeatsW-1:0] burst_beats;
  logic                        burst_is_last;
  logic                        aw_push;
  logic                        aw_ready;
  logic                        route_ready;
  logic                        track_ready;
  gsk_axi_ax_t                 aw_beat;
  w_route_t                    route_in;
  b_track_t                    track_in;

  assign page_left = PageBeats - DmaBeatsW'(split_addr_q[PageBytesLog2-1:BeatBytesLog2]);

  always_comb begin
    burst_beats = split_remaining_q;
    if (burst_beats > MaxBurstBeats) burst_beats = MaxBurstBeats;
    if (burst_beats > page_left) burst_beats = page_left;
  end

  assign burst_is_last = (burst_beats == split_remaining_q);
  assign aw_push = split_valid_q && aw_ready && route_ready && track_ready;
  assign cmd_accept = active_q && (cmd_grant != '0) &&
      (!split_valid_q || (aw_push && burst_is_last));

  always_comb begin
    aw_beat       = '0;
    aw_beat.id    = WriteId;
    aw_beat.addr  = split_addr_q;
    aw_beat.len   = 8'(burst_beats - 1'b1);
    aw_beat.size  = BeatSize;
    aw_beat.burst = BurstIncr;
    aw_beat.cache = CacheModifiable;
  end

  assign route_in = '{
          client: split_client_q,
          len: BurstLenW'(burst_beats - 1'b1),
          last: burst_is_last
      };
  assign track_in = '{client: split_client_q, tag: split_tag_q, last: burst_is_last};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q     <= 1'b0;
      split_addr_q      <= '0;
      split_remaining_q <= '0;
      split_client_q    <= '0;
      split_tag_q       <= '0;
    end else if (cmd_accept) begin
      split_valid_q     <= 1'b1;
      split_addr_q      <= grant_cmd.addr;
      split_remaining_q <= grant_cmd.beats;
      split_client_q    <= grant_client;
      split_tag_q       <= grant_cmd.tag;
    end else if (aw_push) begin
      split_valid_q     <= !burst_is_last;
      split_addr_q      <= split_addr_q + (AxiAddrW'(burst_beats) << BeatBytesLog2);
      split_remaining_q <= split_remaining_q - burst_beats;
    end
  end

  gsk_skid #(
      .data_t(gsk_axi_ax_t)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_ready),
      .in_data_i  (aw_beat),
      .out_valid_o(axi_req_o.aw_valid),
      .out_ready_i(axi_rsp_i.aw_ready),
      .out_data_o (axi_req_o.aw)
  );

  // WRITE DATA
  logic                           route_valid;
  logic                           route_pop;
  w_route_t                       route_head;
  logic           [BurstLenW-1:0] w_beat_q;
  logic                           w_ready;
  logic                           w_push;
  logic                           w_last;
  gsk_axi_w_t                     w_beat;
  gsk_dma_wdata_t                 head_data;
  logic                           head_valid;

  gsk_fifo #(
      .data_t(w_route_t),
      .Depth (MaxWrites)
  ) u_route_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_push),
      .in_ready_o (route_ready),
      .in_data_i  (route_in),
      .out_valid_o(route_valid),
      .out_ready_i(route_pop),
      .out_data_o (route_head),
      .count_o    (  /* unused */)
  );

  always_comb begin
    head_data  = '0;
    head_valid = 1'b0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (route_head.client == ClientW'(c)) begin
        head_data  = dma_req_i[c].wr_data;
        head_valid = dma_req_i[c].wr_data_valid;
      end
    end
  end

  assign w_last    = (w_beat_q == route_head.len);
  assign w_push    = route_valid && head_valid && w_ready;
  assign route_pop = w_push && w_last;
  assign w_beat    = '{data: head_data.data, strb: head_data.strb, last: w_last};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_push) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  gsk_skid #(
      .data_t(gsk_axi_w_t)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_push),
      .in_ready_o (w_ready),
      .in_data_i  (w_beat),
      .out_valid_o(axi_req_o.w_valid),
      .out_ready_i(axi_rsp_i.w_ready),
      .out_data_o (axi_req_o.w)
  );

  // WRITE RESPONSES
  logic                           b_valid;
  logic                           b_ready;
  gsk_axi_b_t                     b_beat;
  logic                           track_valid;
  b_track_t                       track_head;
  logic                           b_fire;
  logic                           error_q;
  logic                           b_error;
  logic          [NumClients-1:0] rsp_ready;
  logic          [NumClients-1:0] rsp_push;
  gsk_dma_wrsp_t                  rsp_in;

  gsk_skid #(
      .data_t(gsk_axi_b_t)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_rsp_i.b_valid),
      .in_ready_o (axi_req_o.b_ready),
      .in_data_i  (axi_rsp_i.b),
      .out_valid_o(b_valid),
      .out_ready_i(b_ready),
      .out_data_o (b_beat)
  );

  gsk_fifo #(
      .data_t(b_track_t),
      .Depth (MaxWrites)
  ) u_track_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_push),
      .in_ready_o (track_ready),
      .in_data_i  (track_in),
      .out_valid_o(track_valid),
      .out_ready_i(b_fire),
      .out_data_o (track_head),
      .count_o    (  /* unused */)
  );

  assign b_error = error_q || b_beat.resp[1];
  assign b_ready = track_valid && (!track_head.last || rsp_ready[track_head.client]);
  assign b_fire  = b_valid && b_ready;
  assign rsp_in  = '{tag: track_head.tag, error: b_error};

  // Bursts of one request are consecutive in B order, so one sticky error flag serves every client.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else if (b_fire) begin
      error_q <= track_head.last ? 1'b0 : b_error;
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_out
    logic          rsp_valid;
    gsk_dma_wrsp_t rsp_head;

    assign rsp_push[c] = b_fire && track_head.last && (track_head.client == ClientW'(c));

    gsk_fifo #(
        .data_t(gsk_dma_wrsp_t),
        .Depth (RspDepth)
    ) u_rsp_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (rsp_push[c]),
        .in_ready_o (rsp_ready[c]),
        .in_data_i  (rsp_in),
        .out_valid_o(rsp_valid),
        .out_ready_i(dma_req_i[c].wr_rsp_ready),
        .out_data_o (rsp_head),
        .count_o    (  /* unused */)
    );

    always_comb begin
      dma_rsp_o[c]               = '0;
      dma_rsp_o[c].wr_cmd_ready  = cmd_accept && cmd_grant[c];
      dma_rsp_o[c].wr_data_ready = route_valid && w_ready && (route_head.client == ClientW'(c));
      dma_rsp_o[c].wr_rsp        = rsp_head;
      dma_rsp_o[c].wr_rsp_valid  = rsp_valid;
    end
  end

  // Only the AW, W and B fields are driven here.
  always_comb begin
    axi_req_o.ar       = '0;
    axi_req_o.ar_valid = 1'b0;
    axi_req_o.r_ready  = 1'b0;
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
`ifndef SYNTHESIS
  command_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_accept |-> grant_cmd.beats != '0 && grant_cmd.beats <= DmaBeatsW'(256));

  command_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_accept |-> grant_cmd.addr[BeatBytesLog2-1:0] == '0);

  response_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid |-> track_valid);

  response_id_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid |-> b_beat.id == WriteId);

  client_last_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_push |-> head_data.last == (w_last && route_head.last));

  burst_in_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_push |-> burst_beats != '0 && burst_beats <= page_left && burst_beats <= MaxBurstBeats);
`endif

endmodule
