// One CA-SCL decoder core with its channel slots, plan slots and task queue.
module gsk_core #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type task_t = gsk_pkg::gsk_task_t,
    parameter type result_t = gsk_pkg::gsk_task_result_t,
    parameter type plan_wr_t = gsk_pkg::gsk_plan_wr_t,
    localparam int unsigned TaskTagW = gsk_pkg::TaskTagW,
    localparam int unsigned NumPe = Cfg.NumPe,
    localparam int unsigned RecLlrW = gsk_pkg::RecLlrW,
    localparam int unsigned Rows = gsk_pkg::cfg_chan_rows(Cfg),
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1
) (
    input  logic                                 clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                 task_valid_i,
    output logic                                 task_ready_o,
    input  task_t                                task_i,
    input  logic                                 cancel_valid_i,
    input  logic     [TaskTagW-1:0]              cancel_tag_i,
    output logic                                 result_valid_o,
    input  logic                                 result_ready_i,
    output result_t                              result_o,
    input  logic                                 plan_wr_valid_i,
    input  plan_wr_t                             plan_wr_i,
    input  logic                                 chan_wr_valid_i,
    input  logic                                 chan_wr_slot_i,
    input  logic     [    RowW-1:0]              chan_wr_row_i,
    input  logic     [ 2*NumPe-1:0][RecLlrW-1:0] chan_wr_data_i,
    input  logic                                 parity_inject_i,
    output logic                                 busy_o
);

  import gsk_pkg::*;
  import gsk_core_pkg::*;

  localparam int unsigned NumPaths = Cfg.NumPaths;
  localparam int unsigned PathW = cfg_path_w(Cfg);
  localparam int unsigned NumStages = Cfg.NMaxLog2;
  localparam int unsigned StageW = (NumStages > 1) ? $clog2(NumStages) : 1;
  localparam int unsigned BetaW = cfg_n_max(Cfg) / 2;
  localparam int unsigned RowLlrs = cfg_chan_row_llrs(Cfg);
  localparam int unsigned NodeW = $bits(gsk_node_t);
  localparam int unsigned InfoW = $bits(gsk_info_t);
  localparam int unsigned InfoWords = 2 * MaxK;
  localparam int unsigned InfoAddrW = $clog2(InfoWords);
  localparam int unsigned SmallSize = 4;
  localparam int unsigned FifoCountW = $clog2(3);
  localparam logic [CyclesW-1:0] CyclesMax = '1;

  // TASK SLOTS
  // A task holds its slot until its result is in the result queue, so run, queue and
  // results together never exceed two.
  task_t                    run_task_q;
  logic                     run_valid_q;
  logic                     run_started_q;
  task_t                    que_task_q;
  logic                     que_valid_q;
  logic                     que_cancel_q;
  logic    [FifoCountW-1:0] fifo_count;
  logic    [           1:0] occupancy;
  logic                     task_accept;
  logic                     start;
  logic                     run_cancel;
  logic                     que_cancel;
  logic                     run_done;
  logic                     run_push;
  logic                     que_push;
  logic                     promote;
  logic                     accept_run;
  logic                     accept_queue;
  logic                     parity_seen_q;
  logic                     engine_parity;
  logic                     psum_parity;
  logic    [   CyclesW-1:0] cycles_q;
  logic                     pc_result_valid;
  result_t                  pc_result;

  assign occupancy = 2'(run_valid_q) + 2'(que_valid_q) + 2'(fifo_count);
  assign task_ready_o = occupancy < 2'd2;
  assign task_accept = task_valid_i && task_ready_o;
  assign start = run_valid_q && !run_started_q && !run_cancel;
  assign run_done = pc_result_valid && run_valid_q && run_started_q;
  assign run_cancel = cancel_valid_i && run_valid_q && cancel_tag_i == run_task_q.tag && !run_done;
  assign que_cancel = cancel_valid_i && que_valid_q && cancel_tag_i == que_task_q.tag;
  assign run_push = run_done || run_cancel;
  assign que_push = que_cancel_q && !run_push;
  assign promote = run_push && que_valid_q && !que_cancel_q && !que_cancel;

  // A task taken in the cycle the running one leaves finds the queue empty, so it runs next.
  assign accept_run = task_accept && (!run_valid_q || run_push);
  assign accept_queue = task_accept && run_valid_q && !run_push;
  assign busy_o = run_valid_q || que_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q   <= 1'b0;
      run_started_q <= 1'b0;
      que_valid_q   <= 1'b0;
      que_cancel_q  <= 1'b0;
      parity_seen_q <= 1'b0;
      cycles_q      <= '0;
    end else begin
      if (start) run_started_q <= 1'b1;

      // run slot
      if (run_push) begin
        run_valid_q   <= promote || accept_run;
        run_started_q <= 1'b0;
      end else if (accept_run) begin
        run_valid_q <= 1'b1;
      end

      // queue slot
      if (que_cancel) que_cancel_q <= 1'b1;
      if (promote || que_push) begin
        que_valid_q  <= 1'b0;
        que_cancel_q <= 1'b0;
      end
      if (accept_queue) que_valid_q <= 1'b1;

      // running task statistics
      if (start) begin
        parity_seen_q <= 1'b0;
        cycles_q      <= '0;
      end else begin
        if (engine_parity || psum_parity) parity_seen_q <= 1'b1;
        if (cycles_q != CyclesMax) cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_run) run_task_q <= task_i;
    else if (promote) run_task_q <= que_task_q;
    if (accept_queue) que_task_q <= task_i;
  end

  // RESULT QUEUE
  result_t result_push;
  logic    fifo_ready;

  always_comb begin
    result_push = '0;
    if (run_done) begin
      result_push        = pc_result;
      result_push.status = parity_seen_q ? TaskParity : TaskDone;
    end else begin
      result_push.status = TaskCancelled;
    end
    result_push.tag    = run_push ? run_task_q.tag : que_task_q.tag;
    result_push.cycles = run_push ? cycles_q + 1'b1 : '0;
  end

  gsk_fifo #(
      .data_t(result_t),
      .Depth (2)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (run_push || que_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (result_push),
      .out_valid_o(result_valid_o),
      .out_ready_i(result_ready_i),
      .out_data_o (result_o),
      .count_o    (fifo_count)
  );

  // CHANNEL SLOTS
  logic                            chan_re;
  logic [     RowW:0]              chan_raddr;
  logic [RowLlrs-1:0][RecLlrW-1:0] chan_rdata;

  gsk_ram_1r1w #(
      .Words(2 * Rows),
      .Width(RowLlrs * RecLlrW)
  ) u_chan_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (chan_wr_valid_i),
      .waddr_i({chan_wr_slot_i, chan_wr_row_i}),
      .wdata_i(chan_wr_data_i),
      .re_i   (chan_re),
      .raddr_i(chan_raddr),
      .rdata_o(chan_rdata)
  );

  // PLAN SLOTS
  // Node and information lists are read one entry at a time, so they sit in RAM.
  logic      [          1:0][DciCrcLen-1:0] crc_init_q;
  logic      [DciCrcLen-1:0]                crc_init;
  logic                                     node_re;
  logic      [NodeAddrW-1:0]                node_raddr;
  gsk_node_t                                node_rdata;
  logic                                     info_re;
  logic      [       KW-1:0]                info_raddr;
  gsk_info_t                                info_rdata;
  logic      [InfoAddrW-1:0]                info_waddr;
  logic      [InfoAddrW-1:0]                info_slot_raddr;

  always_ff @(posedge clk_i) begin
    if (plan_wr_valid_i && plan_wr_i.sel == PlanWrHeader) begin
      crc_init_q[plan_wr_i.slot] <= plan_wr_i.header.crc_init;
    end
  end

  assign crc_init = crc_init_q[run_task_q.plan_slot];

  gsk_ram_1r1w #(
      .Words(2 * MaxNodes),
      .Width(NodeW)
  ) u_node_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (plan_wr_valid_i && plan_wr_i.sel == PlanWrNode),
      .waddr_i({plan_wr_i.slot, plan_wr_i.addr}),
      .wdata_i(plan_wr_i.node),
      .re_i   (node_re),
      .raddr_i({run_task_q.plan_slot, node_raddr}),
      .rdata_o(node_rdata)
  );

  assign info_waddr = (plan_wr_i.slot ? InfoAddrW'(MaxK) : '0) + InfoAddrW'(plan_wr_i.addr);
  assign info_slot_raddr = (run_task_q.plan_slot ? InfoAddrW'(MaxK) : '0) + InfoAddrW'(info_raddr);

  gsk_ram_1r1w #(
      .Words(InfoWords),
      .Width(InfoW)
  ) u_info_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (plan_wr_valid_i && plan_wr_i.sel == PlanWrInfo),
      .waddr_i(info_waddr),
      .wdata_i(plan_wr_i.info),
      .re_i   (info_re),
      .raddr_i(info_slot_raddr),
      .rdata_o(info_rdata)
  );

  // PATH MANAGER
  logic                                        restart;
  logic                                        pass_valid;
  logic                                        pass_ready;
  gsk_pass_kind_e                              pass_kind;
  logic           [ NIndexW-1:0]               pass_leaf;
  logic           [NumPaths-1:0]               pass_hd;
  logic           [NumPaths-1:0][PenaltyW-1:0] pass_base;
  logic           [NumPaths-1:0][PenaltyW-1:0] pass_flip;
  logic                                        rsp_valid;
  logic           [NumPaths-1:0][   PathW-1:0] rsp_parent;
  logic           [NumPaths-1:0]               rsp_bit;
  logic           [NumPaths-1:0]               rsp_active;
  logic                                        rsp_none;
  logic                                        final_pulse;
  logic           [NumPaths-1:0]               active;

  assign restart = start || run_cancel;

  gsk_path_ctrl #(
      .Cfg(Cfg)
  ) u_path_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start),
      .start_task_i    (run_task_q),
      .start_crc_init_i(crc_init),
      .cancel_i        (run_cancel),
      .pass_valid_i    (pass_valid),
      .pass_ready_o    (pass_ready),
      .pass_kind_i     (pass_kind),
      .pass_info_i     (info_rdata),
      .pass_leaf_i     (pass_leaf),
      .pass_hd_i       (pass_hd),
      .pass_base_i     (pass_base),
      .pass_flip_i     (pass_flip),
      .rsp_valid_o     (rsp_valid),
      .rsp_parent_o    (rsp_parent),
      .rsp_bit_o       (rsp_bit),
      .rsp_active_o    (rsp_active),
      .rsp_none_o      (rsp_none),
      .final_i         (final_pulse),
      .result_valid_o  (pc_result_valid),
      .result_o        (pc_result),
      .active_o        (active)
  );

  // SEQUENCER
  gsk_step_cmd_t               step_cmd;
  logic                        step_valid;
  logic                        step_ready;
  logic                        engine_idle;
  gsk_node_kind_e              node_kind;
  logic           [NLog2W-1:0] node_size_log2;
  logic           [       1:0] node_leaf;
  logic                        node_ready;
  logic                        ps_load;
  logic                        ps_load_small;
  logic                        ps_level;
  logic           [StageW-1:0] ps_level_stage;
  logic                        ps_write;
  logic           [StageW-1:0] ps_write_stage;
  logic                        seq_busy;

  gsk_sequencer #(
      .Cfg(Cfg)
  ) u_sequencer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start),
      .cancel_i        (run_cancel),
      .n_log2_i        (run_task_q.n_log2),
      .node_re_o       (node_re),
      .node_raddr_o    (node_raddr),
      .node_rdata_i    (node_rdata),
      .info_re_o       (info_re),
      .info_raddr_o    (info_raddr),
      .cmd_valid_o     (step_valid),
      .cmd_ready_i     (step_ready),
      .cmd_o           (step_cmd),
      .engine_idle_i   (engine_idle),
      .node_kind_o     (node_kind),
      .node_size_log2_o(node_size_log2),
      .node_leaf_o     (node_leaf),
      .node_ready_i    (node_ready),
      .ps_load_o       (ps_load),
      .ps_load_small_o (ps_load_small),
      .ps_level_o      (ps_level),
      .ps_level_stage_o(ps_level_stage),
      .ps_write_o      (ps_write),
      .ps_write_stage_o(ps_write_stage),
      .pass_valid_o    (pass_valid),
      .pass_ready_i    (pass_ready),
      .pass_kind_o     (pass_kind),
      .pass_leaf_o     (pass_leaf),
      .rsp_valid_i     (rsp_valid),
      .rsp_none_i      (rsp_none),
      .final_o         (final_pulse),
      .result_valid_i  (pc_result_valid),
      .busy_o          (seq_busy)
  );

  // STEP ENGINE
  logic [NumPaths-1:0][BetaW-1:0] beta;
  logic                           res_valid;
  llr_t [NumPaths-1:0][NumPe-1:0] res;
  logic                           res_node_alpha;
  logic                           res_node_more;
  logic                           res_node_last;
  logic                           res_first;
  logic                           res_final;

  gsk_step_engine #(
      .Cfg(Cfg)
  ) u_step_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (restart),
      .init_i          (start),
      .n_log2_i        (run_task_q.n_log2),
      .chan_slot_i     (run_task_q.chan_slot),
      .active_i        (active),
      .cmd_valid_i     (step_valid),
      .cmd_ready_o     (step_ready),
      .cmd_i           (step_cmd),
      .beta_i          (beta),
      .chan_re_o       (chan_re),
      .chan_raddr_o    (chan_raddr),
      .chan_rdata_i    (chan_rdata),
      .clone_valid_i   (rsp_valid),
      .clone_parent_i  (rsp_parent),
      .clone_active_i  (rsp_active),
      .res_valid_o     (res_valid),
      .res_o           (res),
      .res_node_alpha_o(res_node_alpha),
      .res_node_more_o (res_node_more),
      .res_node_last_o (res_node_last),
      .res_first_o     (res_first),
      .res_final_o     (res_final),
      .idle_o          (engine_idle),
      .parity_inject_i (parity_inject_i),
      .parity_error_o  (engine_parity)
  );

  // NODE UNIT
  logic [NumPaths-1:0][SmallSize-1:0] codeword;
  logic [NumPaths-1:0]                fill;

  gsk_node_unit #(
      .Cfg(Cfg)
  ) u_node_unit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (restart),
      .kind_i          (node_kind),
      .size_log2_i     (node_size_log2),
      .leaf_i          (node_leaf),
      .res_valid_i     (res_valid),
      .res_i           (res),
      .res_node_alpha_i(res_node_alpha),
      .res_node_more_i (res_node_more),
      .res_node_last_i (res_node_last),
      .res_first_i     (res_first),
      .ready_o         (node_ready),
      .pass_load_i     (pass_valid && pass_ready),
      .hd_o            (pass_hd),
      .base_o          (pass_base),
      .flip_o          (pass_flip),
      .rsp_valid_i     (rsp_valid),
      .rsp_parent_i    (rsp_parent),
      .rsp_bit_i       (rsp_bit),
      .codeword_o      (codeword),
      .fill_o          (fill)
  );

  // PARTIAL SUMS

  gsk_psum #(
      .Cfg(Cfg)
  ) u_psum (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_i          (start),
      .flush_i         (restart),
      .active_i        (active),
      .load_i          (ps_load),
      .load_size_log2_i(node_size_log2),
      .load_small_i    (ps_load_small),
      .load_codeword_i (codeword),
      .load_fill_i     (fill),
      .level_i         (ps_level),
      .level_stage_i   (ps_level_stage),
      .write_i         (ps_write),
      .write_stage_i   (ps_write_stage),
      .clone_valid_i   (rsp_valid),
      .clone_parent_i  (rsp_parent),
      .clone_active_i  (rsp_active),
      .beta_o          (beta),
      .parity_error_o  (psum_parity)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  task_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) task_valid_i && !task_ready_o |=>
      task_valid_i && $stable(
      task_i
  ));

  result_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_push || que_push) |-> fifo_ready);

  one_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(run_push && que_push));

  occupancy_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= 2'd2);

  accept_or_promote_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(promote && task_accept));

  queue_behind_run_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) que_valid_q && !que_cancel_q |->
      run_valid_q);

  // A cancelled task is idle in the cycle after the cancel.
  cancel_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_cancel |=> !seq_busy && engine_idle);

  no_rsp_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> seq_busy);

  result_only_when_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pc_result_valid |-> run_valid_q &&
      run_started_q);

  res_flags_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid && res_node_last |-> res_final);
`endif

endmodule
