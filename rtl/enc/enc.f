rtl/host/gsk_host_pkg.sv
rtl/enc/gsk_enc_pkg.sv
rtl/front/gsk_front_pkg.sv
rtl/front/gsk_prefix_count.sv
rtl/enc/gsk_enc_crc.sv
rtl/enc/gsk_enc_walk.sv
rtl/enc/gsk_enc_front.sv
rtl/enc/gsk_enc_rm.sv
rtl/enc/gsk_enc_out.sv
rtl/enc/gsk_enc_stream.sv
rtl/enc/gsk_enc.sv
