rtl/ingest/lip_ingest_pkg.sv
rtl/ingest/lip_ingest_hdr.sv
rtl/ingest/lip_ingest_stat.sv
rtl/ingest/lip_ingest_count.sv
rtl/ingest/lip_ingest_slot.sv
rtl/ingest/lip_ingest_wr.sv
rtl/ingest/lip_ingest_gather.sv
rtl/ingest/lip_ingest_buf.sv
rtl/ingest/lip_ingest_cs_wr.sv
rtl/ingest/lip_ingest_chan.sv
rtl/ingest/lip_ingest.sv
rtl/ingest/lip_ingest_chk.sv
rtl/ingest/lip_ingest_hdr_chk.sv
rtl/ingest/lip_ingest_wr_chk.sv
rtl/ingest/lip_ingest_buf_chk.sv
rtl/ingest/lip_ingest_cs_wr_chk.sv
