rtl/core/gsk_core_pkg.sv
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
