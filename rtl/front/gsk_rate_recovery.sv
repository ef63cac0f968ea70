// Rate recovery shared by the decoder cores.
module gsk_rate_recovery #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type rr_req_t = gsk_pkg::gsk_rr_req_t,
    parameter type rr_rsp_t = gsk_pkg::gsk_rr_rsp_t,
    parameter type buf_req_t = gsk_pkg::gsk_buf_rd_req_t,
    parameter type buf_rsp_t = gsk_pkg::gsk_buf_rd_rsp_t
) (
    input logic clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic req_valid_i,
    output logic req_ready_o,
    input rr_req_t req_i,
    output logic buf_req_valid_o,
    input logic buf_req_ready_i,
    output buf_req_t buf_req_o,
    input logic buf_rsp_valid_i,
    input buf_rsp_t buf_rsp_i,
    output logic [gsk_pkg::MaxCores-1:0] chan_wr_valid_o,
    output logic chan_wr_slot_o,
    output logic [$clog2(gsk_pkg::cfg_chan_rows(Cfg))-1:0] chan_wr_row_o,
    output logic [gsk_pkg::cfg_chan_row_llrs(Cfg)-1:0][gsk_pkg::RecLlrW-1:0] chan_wr_data_o,
    output logic done_valid_o,
    output rr_rsp_t done_o
);

  import gsk_pkg::*;

  typedef enum logic [2:0] {
    StIdle,
    StStart,
    StGather,
    StCopy,
    StDone
  } state_e;

  state_e state_q;
  rr_req_t req_q;
  logic error_q;

  assign req_ready_o = state_q == StIdle;

  // RUN LIST
  logic run_valid;
  logic run_ready;
  logic [CceW-1:0] run_slot;
  logic [6:0] run_offset;
  logic [6:0] run_length;
  logic run_last;
  logic gather_error;
  logic gather_abort;
  logic gather_done;

  gsk_rr_order u_order (
      .clk_i,
      .rst_ni,
      .start_i     (state_q == StStart),
      .region_i    (req_q.region),
      .start_cce_i (req_q.start_cce),
      .al_log2_i   (req_q.al_log2),
      .abort_i     (gather_abort),
      .run_valid_o (run_valid),
      .run_ready_i (run_ready),
      .run_slot_o  (run_slot),
      .run_offset_o(run_offset),
      .run_length_o(run_length),
      .run_last_o  (run_last)
  );

  // GATHER
  logic chunk_valid;
  logic [5:0] chunk_row;
  logic [LlrPerBeat-1:0] chunk_mask;
  logic [LlrPerBeat-1:0][RecLlrW-1:0] chunk_llr;

  gsk_rr_gather #(
      .Cfg      (Cfg),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_gather (
      .clk_i,
      .rst_ni,
      .start_i      (state_q == StStart),
      .n_log2_i     (req_q.n_log2),
      .e_i          (req_q.e),
      .mode_i       (req_q.mode),
      .run_valid_i  (run_valid),
      .run_ready_o  (run_ready),
      .run_slot_i   (run_slot),
      .run_offset_i (run_offset),
      .run_length_i (run_length),
      .run_last_i   (run_last),
      .buf_req_valid_o,
      .buf_req_ready_i,
      .buf_req_o,
      .buf_rsp_valid_i,
      .buf_rsp_i,
      .chunk_valid_o(chunk_valid),
      .chunk_row_o  (chunk_row),
      .chunk_mask_o (chunk_mask),
      .chunk_llr_o  (chunk_llr),
      .error_o      (gather_error),
      .abort_o      (gather_abort),
      .done_o       (gather_done)
  );

  // STAGING AND COPY
  logic stage_idle;
  logic copy_done;
  logic [ScaleW-1:0] scale;

  gsk_rr_stage #(
      .Cfg(Cfg)
  ) u_stage (
      .clk_i,
      .rst_ni,
      .clear_i      (state_q == StStart),
      .n_log2_i     (req_q.n_log2),
      .shorten_i    (req_q.mode == RmShorten),
      .chunk_valid_i(chunk_valid),
      .chunk_row_i  (chunk_row),
      .chunk_mask_i (chunk_mask),
      .chunk_llr_i  (chunk_llr),
      .idle_o       (stage_idle),
      .copy_i       (state_q == StGather && gather_done && stage_idle && !gather_error),
      .core_i       (req_q.core),
      .slot_i       (req_q.slot),
      .chan_wr_valid_o,
      .chan_wr_slot_o,
      .chan_wr_row_o,
      .chan_wr_data_o,
      .copy_done_o  (copy_done),
      .scale_o      (scale)
  );

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      error_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (req_valid_i) state_q <= StStart;
        end
        StStart: state_q <= StGather;
        StGather: begin
          if (gather_done && stage_idle) begin
            error_q <= gather_error;
            state_q <= gather_error ? StDone : StCopy;
          end
        end
        StCopy: begin
          if (copy_done) state_q <= StDone;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) req_q <= req_i;
  end

  assign done_valid_o = state_q == StDone;

  always_comb begin
    done_o = '0;
    done_o.llr_error = error_q;
    done_o.scale = error_q ? '0 : scale;
  end

`ifndef SYNTHESIS
  one_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o |-> $onehot(
      req_i.core
  ) && int'(req_i.core) < (1 << Cfg.NumCores));
  legal_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && req_ready_o |-> req_i.n_log2 >= 5 && req_i.n_log2 <= NLog2W'(Cfg.NMaxLog2) &&
      int'(req_i.e) == LlrPerCce << req_i.al_log2 &&
      (req_i.mode == RmRepeat) == (int'(req_i.e) >= (1 << req_i.n_log2)));
  req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i);
  no_write_after_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gather_error |-> chan_wr_valid_o == '0);
`endif

endmodule
