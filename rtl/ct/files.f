rtl/ct/lip_ct_rd.sv
rtl/ct/lip_ct_emit.sv
rtl/ct/lip_ct_wcb.sv
rtl/ct/lip_ct_wr.sv
rtl/ct/lip_ct.sv
rtl/ct/lip_ct_chk.sv
