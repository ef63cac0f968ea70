rtl/ingest/gsk_secded_enc.sv
rtl/ingest/gsk_secded_dec.sv
rtl/ingest/gsk_scrubber.sv
rtl/ingest/gsk_cand_mem.sv
rtl/ingest/gsk_occasions.sv
rtl/ingest/gsk_llr_slice.sv
rtl/ingest/gsk_llr_ingest.sv
rtl/ingest/gsk_cand_buf.sv
