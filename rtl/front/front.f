rtl/pkg/gsk_pkg.sv
rtl/pkg/gsk_tables_pkg.sv
rtl/front/gsk_front_pkg.sv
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
