rtl/csr/lip_csr.sv
