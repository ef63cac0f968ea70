rtl/host/gsk_host_pkg.sv
rtl/enc/gsk_enc_pkg.sv
rtl/enc/gsk_enc.sv
