rtl/common/gsk_fifo.sv
rtl/common/gsk_skid.sv
rtl/common/gsk_ram_1rw.sv
rtl/common/gsk_ram_1r1w.sv
rtl/common/gsk_reset_sync.sv
rtl/common/gsk_rr_arb.sv
rtl/common/gsk_regarray.sv
