[tasks]
bmc
pdr

[options]
bmc: mode bmc
bmc: depth 20
pdr: mode prove
multiclock off

[engines]
bmc: smtbmc yices
pdr: abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS --allow-dup-initial-drivers --top gsk_path_mgr_formal gsk_pkg.sv gsk_core_pkg.sv gsk_sorter.sv gsk_path_assign.sv gsk_crc_check.sv gsk_path_select.sv gsk_limit_terms.sv gsk_path_ctrl.sv gsk_bank_table.sv gsk_path_mgr_formal.sv
prep -top gsk_path_mgr_formal

[files]
../../../rtl/pkg/gsk_pkg.sv
../../../rtl/core/gsk_core_pkg.sv
../../../rtl/core/gsk_sorter.sv
../../../rtl/core/gsk_path_assign.sv
../../../rtl/core/gsk_crc_check.sv
../../../rtl/core/gsk_path_select.sv
../../../rtl/core/gsk_limit_terms.sv
../../../rtl/core/gsk_path_ctrl.sv
../../../rtl/core/gsk_bank_table.sv
gsk_path_mgr_formal.sv
