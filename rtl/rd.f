rtl/lip_pkg.sv
-f rtl/tables/files.f
rtl/if/lip_stream_if.sv
rtl/if/lip_phasor_if.sv
rtl/if/lip_shift_if.sv
rtl/if/lip_wr_if.sv
rtl/if/lip_rd_if.sv
rtl/if/lip_pass_if.sv
rtl/if/lip_job_if.sv
rtl/if/lip_ingest_if.sv
rtl/if/lip_evt_if.sv
rtl/if/lip_axis_if.sv
rtl/if/lip_apb_if.sv
rtl/if/lip_raw_if.sv
-f rtl/common/files.f
-f rtl/axi/files.f
-f rtl/csr/files.f
-f rtl/csr/chk.f
-f rtl/seq/files.f
-f rtl/seq/chk.f
-f rtl/ingest/files.f
-f rtl/ct/files.f
-f rtl/route/files.f
-f rtl/fft/files.f
-f rtl/spmul/files.f
-f rtl/phgen/files.f
-f rtl/rcmc/files.f
-f rtl/rcmc/chk.f
-f rtl/out/files.f
-f rtl/dce/files.f
-f rtl/dce/chk.f
rtl/lip_top.sv
