# Exactly-once, in-order completion in the job tracker: accepted jobs fill the entries
# between head and next and nothing else, a record is written only for the head entry once
# it is done, once, and the head moves only by retiring that entry. The bmc task checks
# 24 cycles from reset, enough to fill and retire a ring of 8 jobs. The prove task closes
# the same properties by k-induction of depth 12, so they hold at any depth.
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 24
prove: mode prove
prove: depth 12

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top gsk_host_tracker_formal gsk_pkg.sv gsk_host_pkg.sv gsk_host_tracker.sv gsk_host_tracker_formal.sv
prep -top gsk_host_tracker_formal
async2sync

[files]
../../../rtl/pkg/gsk_pkg.sv
../../../rtl/host/gsk_host_pkg.sv
../../../rtl/host/gsk_host_tracker.sv
gsk_host_tracker_formal.sv
