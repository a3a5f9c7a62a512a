rtl/csr/lip_csr_chk.sv
