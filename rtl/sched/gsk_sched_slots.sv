// Channel-slot and plan-slot tags of every core, with the rate-recovery and planner requests.
module gsk_sched_slots
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter gsk_cfg_t Cfg = GskCfgLarge,
    parameter type rr_req_t = gsk_rr_req_t,
    parameter type plan_req_t = gsk_plan_req_t,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned CoreW = cfg_core_w(Cfg)
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Slot loads decided by dispatch
    input logic                             load_chan_i,
    input logic                             load_plan_i,
    input logic            [     CoreW-1:0] load_core_i,
    input logic                             load_chan_slot_i,
    input logic                             load_plan_slot_i,
    input gsk_chan_key_t                    load_key_i,
    input logic            [        KW-1:0] load_k_i,
    input logic            [        AW-1:0] load_a_i,
    input logic            [     DecEW-1:0] load_e_i,
    input gsk_plan_key_t                    load_plan_key_i,
    input gsk_region_cfg_t                  region_cfg_i    [NumRegions],
    input logic            [NumRegions-1:0] region_clear_i,

    // Room for one more load of each kind
    output logic chan_room_o,
    output logic plan_room_o,

    // Tags
    output logic          [SlotsPerCore-1:0] chan_valid_o  [NumCores],
    output logic          [SlotsPerCore-1:0] chan_loading_o[NumCores],
    output logic          [SlotsPerCore-1:0] chan_error_o  [NumCores],
    output gsk_chan_key_t                    chan_key_o    [NumCores][SlotsPerCore],
    output logic          [SlotsPerCore-1:0] plan_valid_o  [NumCores],
    output logic          [SlotsPerCore-1:0] plan_loading_o[NumCores],
    output gsk_plan_key_t                    plan_key_o    [NumCores][SlotsPerCore],

    // Shared planner
    output logic      plan_req_valid_o,
    input  logic      plan_req_ready_i,
    output plan_req_t plan_req_o,
    input  logic      plan_done_i,

    // Shared rate recovery
    output logic    rr_req_valid_o,
    input  logic    rr_req_ready_i,
    output rr_req_t rr_req_o,
    input  logic    rr_done_i,
    input  logic    rr_llr_error_i,
    input  logic    [ScaleW-1:0] rr_scale_i,

    // LLR scale S of every loaded channel slot
    output logic [ScaleW-1:0] chan_scale_o[NumCores][SlotsPerCore]
);

  localparam int unsigned LoadDepth = NumCores * SlotsPerCore;

  typedef struct packed {
    logic core;
    logic slot;
  } load_ref_t;

  // TAGS
  // A slot stays loading from its request until the unit's done pulse, whatever happens
  // to its tag in between, so it is never handed out while a write may still land in it.
  logic          [SlotsPerCore-1:0] chan_valid_q     [NumCores];
  logic          [SlotsPerCore-1:0] chan_loading_q   [NumCores];
  logic          [SlotsPerCore-1:0] chan_error_q     [NumCores];
  gsk_chan_key_t                    chan_key_q       [NumCores] [SlotsPerCore];
  logic          [      ScaleW-1:0] chan_scale_q     [NumCores] [SlotsPerCore];
  logic          [SlotsPerCore-1:0] plan_valid_q     [NumCores];
  logic          [SlotsPerCore-1:0] plan_loading_q   [NumCores];
  gsk_plan_key_t                    plan_key_q       [NumCores] [SlotsPerCore];

  // REQUESTS
  // Both requests are registered, so each valid holds until its own ready.
  logic                             rr_valid_q;
  logic                             plan_valid_q_out;
  rr_req_t                          rr_q;
  plan_req_t                        plan_q;
  logic                             rr_fifo_ready;
  logic                             rr_fifo_valid;
  load_ref_t                        rr_fifo_head;
  logic                             plan_fifo_ready;
  logic                             plan_fifo_valid;
  load_ref_t                        plan_fifo_head;

  assign chan_room_o = !rr_valid_q && rr_fifo_ready;
  assign plan_room_o = !plan_valid_q_out && plan_fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_valid_q       <= 1'b0;
      plan_valid_q_out <= 1'b0;
    end else begin
      if (load_chan_i) rr_valid_q <= 1'b1;
      else if (rr_req_ready_i) rr_valid_q <= 1'b0;
      if (load_plan_i) plan_valid_q_out <= 1'b1;
      else if (plan_req_ready_i) plan_valid_q_out <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_chan_i) begin
      rr_q           <= '0;
      rr_q.region    <= region_cfg_i[load_key_i.region];
      rr_q.start_cce <= load_key_i.start_cce;
      rr_q.al_log2   <= load_key_i.al_log2;
      rr_q.e         <= load_e_i;
      rr_q.n_log2    <= load_key_i.n_log2;
      rr_q.mode      <= load_key_i.mode;
      rr_q.core      <= MaxCores'(1) << load_core_i;
      rr_q.slot      <= load_chan_slot_i;
    end
    if (load_plan_i) begin
      plan_q        <= '0;
      plan_q.core   <= MaxCores'(1) << load_core_i;
      plan_q.slot   <= load_plan_slot_i;
      plan_q.n_log2 <= load_key_i.n_log2;
      plan_q.k      <= load_k_i;
      plan_q.a      <= load_a_i;
      plan_q.e      <= load_e_i;
      plan_q.mode   <= load_key_i.mode;
    end
  end

  assign rr_req_valid_o = rr_valid_q;
  assign rr_req_o = rr_q;
  assign plan_req_valid_o = plan_valid_q_out;
  assign plan_req_o = plan_q;

  // Both units finish their requests in order. The fill counts are not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  gsk_fifo #(
      .data_t(load_ref_t),
      .Depth (LoadDepth)
  ) u_rr_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load_chan_i),
      .in_ready_o (rr_fifo_ready),
      .in_data_i  ('{core: load_core_i[0], slot: load_chan_slot_i}),
      .out_valid_o(rr_fifo_valid),
      .out_ready_i(rr_done_i),
      .out_data_o (rr_fifo_head),
      .count_o    ()
  );

  gsk_fifo #(
      .data_t(load_ref_t),
      .Depth (LoadDepth)
  ) u_plan_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load_plan_i),
      .in_ready_o (plan_fifo_ready),
      .in_data_i  ('{core: load_core_i[0], slot: load_plan_slot_i}),
      .out_valid_o(plan_fifo_valid),
      .out_ready_i(plan_done_i),
      .out_data_o (plan_fifo_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TAG UPDATE
  for (genvar c = 0; c < NumCores; c++) begin : gen_tags
    for (genvar s = 0; s < SlotsPerCore; s++) begin : gen_slot
      logic chan_load;
      logic plan_load;
      logic chan_done;
      logic plan_done;
      assign chan_load = load_chan_i && (load_core_i == CoreW'(c)) && (load_chan_slot_i == s[0]);
      assign plan_load = load_plan_i && (load_core_i == CoreW'(c)) && (load_plan_slot_i == s[0]);
      assign chan_done = rr_done_i && (rr_fifo_head.core == c[0]) && (rr_fifo_head.slot == s[0]);
      assign plan_done = plan_done_i && (plan_fifo_head.core == c[0]) &&
          (plan_fifo_head.slot == s[0]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          chan_valid_q[c][s]   <= 1'b0;
          chan_loading_q[c][s] <= 1'b0;
          chan_error_q[c][s]   <= 1'b0;
          plan_valid_q[c][s]   <= 1'b0;
          plan_loading_q[c][s] <= 1'b0;
        end else begin
          if (region_clear_i[chan_key_q[c][s].region]) chan_valid_q[c][s] <= 1'b0;
          if (chan_done) begin
            chan_loading_q[c][s] <= 1'b0;
            chan_error_q[c][s]   <= rr_llr_error_i;
          end
          if (chan_load) begin
            chan_valid_q[c][s]   <= 1'b1;
            chan_loading_q[c][s] <= 1'b1;
            chan_error_q[c][s]   <= 1'b0;
          end
          if (plan_done) plan_loading_q[c][s] <= 1'b0;
          if (plan_load) begin
            plan_valid_q[c][s]   <= 1'b1;
            plan_loading_q[c][s] <= 1'b1;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (chan_load) chan_key_q[c][s] <= load_key_i;
        if (chan_done) chan_scale_q[c][s] <= rr_scale_i;
        if (plan_load) plan_key_q[c][s] <= load_plan_key_i;
      end

`ifndef SYNTHESIS
      // A loaded slot holds at most 63 N.
      scale_bound_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          chan_valid_q[c][s] && !chan_loading_q[c][s] |->
          32'(chan_scale_q[c][s]) <= RecLlrMax * (1 << chan_key_q[c][s].n_log2));

      // The dispatch never picks a slot whose load is still in flight.
      no_load_over_load_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!chan_load || !chan_loading_q[c][s]) && (!plan_load || !plan_loading_q[c][s]));
`endif
    end

    assign chan_valid_o[c]   = chan_valid_q[c];
    assign chan_loading_o[c] = chan_loading_q[c];
    assign chan_error_o[c]   = chan_error_q[c];
    assign chan_key_o[c]     = chan_key_q[c];
    assign chan_scale_o[c]   = chan_scale_q[c];
    assign plan_valid_o[c]   = plan_valid_q[c];
    assign plan_loading_o[c] = plan_loading_q[c];
    assign plan_key_o[c]     = plan_key_q[c];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  rr_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rr_req_valid_o && !rr_req_ready_i |=> rr_req_valid_o && $stable(
      rr_req_o
  ));

  plan_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      plan_req_valid_o && !plan_req_ready_i |=> plan_req_valid_o && $stable(
      plan_req_o
  ));

  rr_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rr_done_i |-> rr_fifo_valid);

  plan_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_done_i |-> plan_fifo_valid);

  load_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!load_chan_i || chan_room_o) && (!load_plan_i || plan_room_o));
`endif

endmodule
