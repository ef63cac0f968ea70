// Read side of the DMA engine.
module gsk_dma_rd #(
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
    // The read side uses the AR and R fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_rsp_t axi_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  import gsk_pkg::*;

  localparam int unsigned NumIds = AxiMaxReads;
  localparam int unsigned IdW = $clog2(NumIds);
  localparam int unsigned ClientW = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int unsigned OutstandingW = $clog2(AxiMaxReads + 1);
  localparam int unsigned BeatBytesLog2 = $clog2(AxiStrbW);
  localparam int unsigned PageBytesLog2 = 12;
  localparam int unsigned PageBeatsW = PageBytesLog2 - BeatBytesLog2;
  localparam logic [2:0] BeatSize = 3'(BeatBytesLog2);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [DmaBeatsW-1:0] MaxBurstBeats = DmaBeatsW'(AxiMaxBurst);
  localparam logic [DmaBeatsW-1:0] PageBeats = DmaBeatsW'(1 << PageBeatsW);

  typedef struct packed {
    logic                 busy;
    logic                 orphaned;
    logic                 error;
    logic [ClientW-1:0]   client;
    logic [DmaTagW-1:0]   tag;
    logic [DmaBeatsW-1:0] remaining;  // beats still to come back for the request
  } id_entry_t;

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
  logic         [NumClients-1:0] orphan;
  logic                          cmd_accept;
  logic         [   ClientW-1:0] grant_client;
  gsk_dma_cmd_t                  grant_cmd;

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_in
    assign orphan[c]      = dma_req_i[c].orphan;
    assign cmd_request[c] = dma_req_i[c].rd_cmd_valid && !dma_req_i[c].orphan;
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
        grant_cmd    = dma_req_i[c].rd_cmd;
      end
    end
  end

  // ID ALLOCATION
  id_entry_t [NumIds-1:0] id_table_q;
  logic                   id_free;
  logic      [   IdW-1:0] free_id;

  always_comb begin
    id_free = 1'b0;
    free_id = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (!id_table_q[i].busy) begin
        id_free = 1'b1;
        free_id = IdW'(i);
      end
    end
  end

  // BURST SPLIT
  logic                           split_valid_q;
  logic        [    AxiAddrW-1:0] split_addr_q;
  logic        [   DmaBeatsW-1:0] split_remaining_q;
  logic        [         IdW-1:0] split_id_q;
  logic        [   DmaBeatsW-1:0] page_left;
  logic        [   DmaBeatsW-1:0] burst_beats;
  logic                           burst_is_last;
  logic                           split_abort;
  logic                           ar_push;
  logic                           ar_ready;
  logic        [OutstandingW-1:0] outstanding_q;
  logic                           burst_done;
  gsk_axi_ax_t                    ar_beat;

  // Bursts not yet issued for an orphaned request are dropped.
  assign split_abort = split_valid_q && id_table_q[split_id_q].orphaned;

  assign page_left   = PageBeats - DmaBeatsW'(split_addr_q[PageBytesLog2-1:BeatBytesLog2]);

  always_comb begin
    burst_beats = split_remaining_q;
    if (burst_beats > MaxBurstBeats) burst_beats = MaxBurstBeats;
    if (burst_beats > page_left) burst_beats = page_left;
  end

  assign burst_is_last = (burst_beats == split_remaining_q);
  assign ar_push = split_valid_q && !split_abort && ar_ready &&
      (outstanding_q != OutstandingW'(AxiMaxReads));
  assign cmd_accept = active_q && (cmd_grant != '0) && id_free &&
      (!split_valid_q || (ar_push && burst_is_last));

  always_comb begin
    ar_beat       = '0;
    ar_beat.id    = AxiIdW'(split_id_q);
    ar_beat.addr  = split_addr_q;
    ar_beat.len   = 8'(burst_beats - 1'b1);
    ar_beat.size  = BeatSize;
    ar_beat.burst = BurstIncr;
    ar_beat.cache = CacheModifiable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q     <= 1'b0;
      split_addr_q      <= '0;
      split_remaining_q <= '0;
      split_id_q        <= '0;
    end else if (cmd_accept) begin
      split_valid_q     <= 1'b1;
      split_addr_q      <= grant_cmd.addr;
      split_remaining_q <= grant_cmd.beats;
      split_id_q        <= free_id;
    end else if (split_abort) begin
      split_valid_q <= 1'b0;
    end else if (ar_push) begin
      split_valid_q     <= !burst_is_last;
      split_addr_q      <= split_addr_q + (AxiAddrW'(burst_beats) << BeatBytesLog2);
      split_remaining_q <= split_remaining_q - burst_beats;
    end
  end

  gsk_skid #(
      .data_t(gsk_axi_ax_t)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_ready),
      .in_data_i  (ar_beat),
      .out_valid_o(axi_req_o.ar_valid),
      .out_ready_i(axi_rsp_i.ar_ready),
      .out_data_o (axi_req_o.ar)
  );

  // READ DATA
  logic                        r_valid;
  logic                        r_ready;
  gsk_axi_r_t                  r_beat;
  id_entry_t                   r_entry;
  logic       [       IdW-1:0] r_id;
  logic                        r_discard;
  logic                        r_fire;
  logic                        r_error;
  logic       [NumClients-1:0] client_ready;

  gsk_skid #(
      .data_t(gsk_axi_r_t)
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_rsp_i.r_valid),
      .in_ready_o (axi_req_o.r_ready),
      .in_data_i  (axi_rsp_i.r),
      .out_valid_o(r_valid),
      .out_ready_i(r_ready),
      .out_data_o (r_beat)
  );

  assign r_id       = r_beat.id[IdW-1:0];
  assign r_entry    = id_table_q[r_id];
  assign r_discard  = r_entry.orphaned || orphan[r_entry.client];
  assign r_error    = r_entry.error || r_beat.resp[1];
  assign r_ready    = r_discard || client_ready[r_entry.client];
  assign r_fire     = r_valid && r_ready;
  assign burst_done = r_fire && r_beat.last;

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_out
    logic           data_valid;
    gsk_dma_rdata_t data;

    assign client_ready[c] = dma_req_i[c].rd_data_ready;
    assign data_valid = r_valid && !r_discard && (r_entry.client == ClientW'(c));
    assign data = '{
            data: r_beat.data,
            tag: r_entry.tag,
            last: (r_entry.remaining == DmaBeatsW'(1)),
            error: r_error
        };

    always_comb begin
      dma_rsp_o[c]               = '0;
      dma_rsp_o[c].rd_cmd_ready  = cmd_accept && cmd_grant[c];
      dma_rsp_o[c].rd_data_valid = data_valid;
      dma_rsp_o[c].rd_data       = data;
    end

`ifndef SYNTHESIS
    read_data_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        data_valid && !client_ready[c] && !orphan[c]
        |=> orphan[c] || (data_valid && $stable(
        data
    )));
`endif
  end

  // ID TABLE
  // Each entry counts down by the beat taken and by the beats of an aborted split.
  logic [NumIds-1:0][DmaBeatsW-1:0] retire;

  always_comb begin
    for (int unsigned i = 0; i < NumIds; i++) begin
      retire[i] = '0;
      if (r_fire && (r_id == IdW'(i))) retire[i] = DmaBeatsW'(1);
      if (split_abort && (split_id_q == IdW'(i))) retire[i] = retire[i] + split_remaining_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_table_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (id_table_q[i].busy && orphan[id_table_q[i].client]) id_table_q[i].orphaned <= 1'b1;
      end

      for (int unsigned i = 0; i < NumIds; i++) begin
        if (retire[i] != '0) begin
          id_table_q[i].remaining <= id_table_q[i].remaining - retire[i];
          if (id_table_q[i].remaining == retire[i]) id_table_q[i].busy <= 1'b0;
        end
      end

      if (r_fire) id_table_q[r_id].error <= r_error;

      // A freed ID is never the free ID of the same cycle, so the two writes never meet.
      if (cmd_accept) begin
        id_table_q[free_id] <= '{
            busy: 1'b1,
            orphaned: 1'b0,
            error: 1'b0,
            client: grant_client,
            tag: grant_cmd.tag,
            remaining: grant_cmd.beats
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (ar_push && !burst_done) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (burst_done && !ar_push) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Only the AR and R fields are driven here.
  always_comb begin
    axi_req_o.aw       = '0;
    axi_req_o.aw_valid = 1'b0;
    axi_req_o.w        = '0;
    axi_req_o.w_valid  = 1'b0;
    axi_req_o.b_ready  = 1'b0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  command_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_accept |-> grant_cmd.beats != '0 && grant_cmd.beats <= DmaBeatsW'(256));

  command_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_accept |-> grant_cmd.addr[BeatBytesLog2-1:0] == '0);

  read_id_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid |-> r_beat.id < AxiIdW'(NumIds) && r_entry.busy);

  read_last_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid && r_entry.remaining == DmaBeatsW'(1) |-> r_beat.last);

  outstanding_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= OutstandingW'(AxiMaxReads));

  burst_in_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_push |-> burst_beats != '0 && burst_beats <= page_left && burst_beats <= MaxBurstBeats);
`endif

endmodule
