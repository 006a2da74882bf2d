rtl/csr/gg_csr.sv
