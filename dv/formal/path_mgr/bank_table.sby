[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 10
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --allow-dup-initial-drivers --top gsk_bank_table_formal gsk_pkg.sv gsk_bank_table.sv gsk_bank_table_formal.sv
prep -top gsk_bank_table_formal

[files]
../../../rtl/pkg/gsk_pkg.sv
../../../rtl/core/gsk_bank_table.sv
gsk_bank_table_formal.sv
