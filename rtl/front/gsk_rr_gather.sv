// Gathers a candidate's LLRs from the candidate buffer into rows of 16 code positions.
module gsk_rr_gather #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type buf_req_t = gsk_pkg::gsk_buf_rd_req_t,
    parameter type buf_rsp_t = gsk_pkg::gsk_buf_rd_rsp_t
) (
    input  logic                                                                  clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                                  start_i,
    input  logic                  [    gsk_pkg::NLog2W-1:0]                       n_log2_i,
    input  logic                  [     gsk_pkg::DecEW-1:0]                       e_i,
    input  gsk_pkg::gsk_rm_mode_e                                                 mode_i,
    input  logic                                                                  run_valid_i,
    output logic                                                                  run_ready_o,
    input  logic                  [      gsk_pkg::CceW-1:0]                       run_slot_i,
    input  logic                  [                    6:0]                       run_offset_i,
    input  logic                  [                    6:0]                       run_length_i,
    input  logic                                                                  run_last_i,
    output logic                                                                  buf_req_valid_o,
    input  logic                                                                  buf_req_ready_i,
    output buf_req_t                                                              buf_req_o,
    input  logic                                                                  buf_rsp_valid_i,
    input  buf_rsp_t                                                              buf_rsp_i,
    output logic                                                                  chunk_valid_o,
    output logic                  [                    5:0]                       chunk_row_o,
    output logic                  [gsk_pkg::LlrPerBeat-1:0]                       chunk_mask_o,
    output logic                  [gsk_pkg::LlrPerBeat-1:0][gsk_pkg::RecLlrW-1:0] chunk_llr_o,
    output logic                                                                  error_o,
    output logic                                                                  abort_o,
    output logic                                                                  done_o
);

  import gsk_pkg::*;

  localparam int unsigned Lanes = LlrPerBeat;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned RowW = 6;  // rows of 16 code positions, up to N = 1,024
  localparam int unsigned PosW = NLog2W + 8;
  localparam int unsigned Outstanding = 8;
  localparam int unsigned TagIdxW = $clog2(Outstanding);
  localparam int unsigned BufAddrW = cfg_buf_addr_w(Cfg);
  localparam int unsigned WordW = $clog2(WordsPerCce);
  localparam logic signed [RecLlrW-1:0] ShortenLlr = RecLlrW'(RecLlrMax);

  typedef enum logic [1:0] {
    StIdle,
    StGather,
    StFill,
    StDone
  } state_e;

  state_e state_q;
  logic error_q;

  // READ REQUESTS
  // Words of one run are read in order, each tagged with the part of it that belongs to the run.
  logic run_active_q;
  logic [3:0] word_q;
  logic [3:0] word_now;
  logic [3:0] last_word;
  logic [3:0] first_word;
  logic [6:0] run_end;
  logic issued_all_q;
  logic [TagIdxW:0] pending_q;
  logic issue;

  assign first_word = 4'(run_offset_i >> LaneW);
  assign run_end = run_offset_i + run_length_i - 1'b1;
  assign last_word = 4'(run_end >> LaneW);
  // After an uncorrectable word a request already offered still waits for its handshake
  logic held_q;

  assign issue = state_q == StGather && run_valid_i && !issued_all_q && (!error_q || held_q) &&
      pending_q < (TagIdxW + 1)'(Outstanding);
  assign buf_req_valid_o = issue;
  assign run_ready_o = issue && buf_req_ready_i && word_now == last_word;

  // A new run starts at its first word in the cycle it arrives
  assign word_now = run_active_q ? word_q : first_word;

  always_comb begin
    buf_req_o = '0;
    buf_req_o.addr = $bits(buf_req_o.addr)'(BufAddrW'({run_slot_i, WordW'(word_now)}));
  end

  // Tag queue
  logic [Outstanding-1:0][LaneW-1:0] tag_first_q;
  logic [Outstanding-1:0][LaneW:0] tag_count_q;
  logic [TagIdxW-1:0] tag_write_q;
  logic [TagIdxW-1:0] tag_read_q;
  logic [LaneW-1:0] new_first;
  logic [LaneW-1:0] new_final;

  assign new_first = (word_now == first_word) ? LaneW'(run_offset_i) : '0;
  assign new_final = (word_now == last_word) ? LaneW'(run_end) : LaneW'(Lanes - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      run_active_q <= 1'b0;
      issued_all_q <= 1'b0;
      pending_q <= '0;
      tag_write_q <= '0;
      tag_read_q <= '0;
      held_q <= 1'b0;
    end else if (start_i) begin
      run_active_q <= 1'b0;
      issued_all_q <= 1'b0;
      pending_q <= '0;
      tag_write_q <= '0;
      tag_read_q <= '0;
    end else begin
      held_q <= issue && !buf_req_ready_i;
      if (issue && buf_req_ready_i) begin
        tag_write_q <= tag_write_q + 1'b1;
        if (word_now == last_word) begin
          run_active_q <= 1'b0;
          if (run_last_i) issued_all_q <= 1'b1;
        end else begin
          run_active_q <= 1'b1;
          word_q <= word_now + 1'b1;
        end
      end
      if (buf_rsp_valid_i) tag_read_q <= tag_read_q + 1'b1;
      pending_q <= pending_q + (TagIdxW + 1)'(issue && buf_req_ready_i) -
          (TagIdxW + 1)'(buf_rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue && buf_req_ready_i) begin
      tag_first_q[tag_write_q] <= new_first;
      tag_count_q[tag_write_q] <= (LaneW + 1)'(new_final) - (LaneW + 1)'(new_first) + 1'b1;
    end
  end

  // PACKING
  // Up to 31 LLRs wait here. Puncturing starts the first row at (N - E) mod 16.
  logic [2*Lanes-1:0][ChanLlrW-1:0] pack_q;
  logic [LaneW:0] fill_q;
  logic [LaneW-1:0] lead_q;  // unused lanes of the first row
  logic first_row_q;
  logic [RowW-1:0] row_q;
  logic [RowW-1:0] last_row;
  logic [PosW-1:0] n_value;
  logic [PosW-1:0] punctured;
  logic [LaneW-1:0] word_first;
  logic [LaneW:0] word_count;
  logic [2*Lanes-1:0][ChanLlrW-1:0] merged;
  logic [LaneW+1:0] merged_fill;
  logic take;

  assign n_value = PosW'(1) << n_log2_i;
  assign punctured = n_value - PosW'(e_i);
  assign last_row = RowW'((n_value >> LaneW) - 1'b1);
  assign word_first = tag_first_q[tag_read_q];
  assign word_count = tag_count_q[tag_read_q];
  assign take = buf_rsp_valid_i && !error_q && !buf_rsp_i.uncorrectable;

  always_comb begin
    merged = pack_q;
    for (int unsigned slot = 0; slot < 2 * Lanes; slot++) begin
      logic [LaneW:0] relative;
      relative = (LaneW + 1)'(slot) - fill_q;
      if ((LaneW + 2)'(slot) >= (LaneW + 2)'(fill_q) && relative < word_count) begin
        merged[slot] = buf_rsp_i.data[LaneW'(relative)+word_first];
      end
    end
    merged_fill = (LaneW + 2)'(fill_q) + (LaneW + 2)'(take ? word_count : '0);
  end

  // Rows out
  logic flush;
  logic out_valid_q;
  logic [RowW-1:0] out_row_q;
  logic [Lanes-1:0] out_mask_q;
  logic [Lanes-1:0][RecLlrW-1:0] out_llr_q;
  logic [Lanes-1:0] lead_mask;
  logic [Lanes-1:0] fill_mask;
  logic [Lanes-1:0] shorten_mask;
  logic [LaneW-1:0] shorten_first;
  logic [RowW-1:0] shorten_row;

  assign lead_mask = first_row_q ? ~((Lanes'(1) << lead_q) - 1'b1) : '1;
  assign fill_mask = (Lanes'(1) << fill_q[LaneW-1:0]) - 1'b1;
  assign flush = state_q == StGather && issued_all_q && pending_q == '0 && !buf_rsp_valid_i &&
      fill_q != '0 && !error_q;
  assign shorten_first = LaneW'(e_i);
  assign shorten_row = RowW'(e_i >> LaneW);
  assign shorten_mask = (row_q == shorten_row) ? ~((Lanes'(1) << shorten_first) - 1'b1) : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      error_q <= 1'b0;
      fill_q <= '0;
      lead_q <= '0;
      first_row_q <= 1'b0;
      row_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= 1'b0;
      unique case (state_q)
        StIdle, StDone: begin
          if (start_i) begin
            state_q <= StGather;
            error_q <= 1'b0;
            first_row_q <= 1'b1;
            if (mode_i == RmPuncture) begin
              fill_q <= (LaneW + 1)'(punctured[LaneW-1:0]);
              lead_q <= punctured[LaneW-1:0];
              row_q  <= RowW'(punctured >> LaneW);
            end else begin
              fill_q <= '0;
              lead_q <= '0;
              row_q  <= '0;
            end
          end
        end
        StGather: begin
          if (buf_rsp_valid_i && buf_rsp_i.uncorrectable) error_q <= 1'b1;
          if (take) begin
            if (merged_fill >= (LaneW + 2)'(Lanes)) begin
              out_valid_q <= 1'b1;
              fill_q <= (LaneW + 1)'(merged_fill - (LaneW + 2)'(Lanes));
              first_row_q <= 1'b0;
              row_q <= (row_q == last_row) ? '0 : row_q + 1'b1;
            end else begin
              fill_q <= (LaneW + 1)'(merged_fill);
            end
          end else if (flush) begin
            out_valid_q <= 1'b1;
            fill_q <= '0;
            first_row_q <= 1'b0;
          end else if (issued_all_q && pending_q == '0 && !buf_rsp_valid_i) begin
            state_q <= (mode_i == RmShorten && !error_q) ? StFill : StDone;
            row_q   <= shorten_row;
          end
          // A request still held after the error must finish its handshake and its read,
          // and the run list must see the abort, before the gather stops.
          if (error_q && !held_q && pending_q == '0 && !buf_rsp_valid_i) state_q <= StDone;
        end
        StFill: begin
          out_valid_q <= 1'b1;
          row_q <= row_q + 1'b1;
          if (row_q == last_row) state_q <= StDone;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StGather && take) begin
      if (merged_fill >= (LaneW + 2)'(Lanes))
        pack_q <= {(Lanes * ChanLlrW)'(0), merged[2*Lanes-1:Lanes]};
      else pack_q <= merged;
    end
    out_row_q <= row_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      out_llr_q[lane] <= RecLlrW'($signed(merged[lane]));
    end
    if (state_q == StFill) begin
      out_mask_q <= shorten_mask;
      out_llr_q  <= {Lanes{ShortenLlr}};
    end else if (flush) begin
      out_mask_q <= lead_mask & fill_mask;
    end else begin
      out_mask_q <= lead_mask;
    end
  end

  assign chunk_valid_o = out_valid_q;
  assign chunk_row_o = out_row_q;
  assign chunk_mask_o = out_mask_q;
  assign chunk_llr_o = out_llr_q;
  assign error_o = error_q;
  assign abort_o = state_q == StGather && error_q && !held_q;
  assign done_o = state_q == StDone && !out_valid_q;

`ifndef SYNTHESIS
  error_exit_aborts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StGather && error_q && !start_i ##1 state_q != StGather |->
      $past(
      abort_o
  ) && $past(
      pending_q
  ) == '0);
  slot_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_req_valid_o |-> int'(run_slot_i) < cfg_cce_slots(
      Cfg
  ));
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_req_valid_o && buf_req_ready_i |-> pending_q < (TagIdxW + 1)'(Outstanding));
  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_rsp_valid_i |-> pending_q != '0);
  abort_only_gathering :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !abort_o);
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_req_valid_o && !buf_req_ready_i |=> buf_req_valid_o && $stable(
      buf_req_o
  ));
  pack_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> merged_fill < (LaneW + 2)'(2 * Lanes));
`endif

endmodule
