rtl/pkg/gsk_pkg.sv
rtl/pkg/gsk_tables_pkg.sv
rtl/front/gsk_front_pkg.sv
rtl/host/gsk_host_pkg.sv
rtl/core/gsk_core_pkg.sv
rtl/sched/gsk_sched_pkg.sv
rtl/enc/gsk_enc_pkg.sv
rtl/common/gsk_fifo.sv
rtl/common/gsk_skid.sv
rtl/common/gsk_ram_1rw.sv
rtl/common/gsk_ram_1r1w.sv
rtl/common/gsk_reset_sync.sv
rtl/common/gsk_rr_arb.sv
rtl/common/gsk_regarray.sv
rtl/host/gsk_host_axil.sv
rtl/host/gsk_host_regions.sv
rtl/host/gsk_host_regs.sv
rtl/host/gsk_host_errlog.sv
rtl/host/gsk_host_logmerge.sv
rtl/host/gsk_host_srst.sv
rtl/host/gsk_host_check.sv
rtl/host/gsk_host_table.sv
rtl/host/gsk_host_fetch.sv
rtl/host/gsk_host_tracker.sv
rtl/host/gsk_host.sv
rtl/dma/gsk_dma_rd.sv
rtl/dma/gsk_dma_wr.sv
rtl/dma/gsk_dma.sv
rtl/ingest/gsk_secded_enc.sv
rtl/ingest/gsk_secded_dec.sv
rtl/ingest/gsk_scrubber.sv
rtl/ingest/gsk_cand_mem.sv
rtl/ingest/gsk_occasions.sv
rtl/ingest/gsk_llr_slice.sv
rtl/ingest/gsk_llr_ingest.sv
rtl/ingest/gsk_cand_buf.sv
rtl/sched/gsk_sched_release.sv
rtl/sched/gsk_sched_jobs.sv
rtl/sched/gsk_sched_cands.sv
rtl/sched/gsk_sched_slots.sv
rtl/sched/gsk_sched_dispatch.sv
rtl/sched/gsk_sched.sv
rtl/err/gsk_err_ctrl.sv
rtl/front/gsk_lowest_one.sv
rtl/front/gsk_prefix_count.sv
rtl/front/gsk_plan_scan.sv
rtl/front/gsk_plan_info.sv
rtl/front/gsk_plan_walk.sv
rtl/front/gsk_plan_nodes.sv
rtl/front/gsk_planner.sv
rtl/front/gsk_rr_order.sv
rtl/front/gsk_rr_gather.sv
rtl/front/gsk_rr_stage.sv
rtl/front/gsk_rate_recovery.sv
rtl/core/gsk_crc_check.sv
rtl/core/gsk_sorter.sv
rtl/core/gsk_path_assign.sv
rtl/core/gsk_path_select.sv
rtl/core/gsk_limit_terms.sv
rtl/core/gsk_path_ctrl.sv
rtl/core/gsk_bank_table.sv
rtl/core/gsk_stage_mem.sv
rtl/core/gsk_step_engine.sv
rtl/core/gsk_node_unit.sv
rtl/core/gsk_psum.sv
rtl/core/gsk_sequencer.sv
rtl/core/gsk_core.sv
rtl/enc/gsk_enc_crc.sv
rtl/enc/gsk_enc_walk.sv
rtl/enc/gsk_enc_front.sv
rtl/enc/gsk_enc_rm.sv
rtl/enc/gsk_enc_out.sv
rtl/enc/gsk_enc_stream.sv
rtl/enc/gsk_enc.sv
rtl/top/gsk_top.sv
