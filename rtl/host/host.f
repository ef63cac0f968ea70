rtl/host/gsk_host_pkg.sv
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
