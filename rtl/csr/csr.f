rtl/csr/gg_csr_axil.sv
rtl/csr/gg_csr_cnt_set.sv
rtl/csr/gg_csr_cnt_pmac.sv
rtl/csr/gg_csr_cnt_cut.sv
rtl/csr/gg_csr_cnt.sv
rtl/csr/gg_csr_cut.sv
rtl/csr/gg_csr.sv
rtl/csr/gg_csr_chk.sv
rtl/csr/gg_csr_cnt_pmac_chk.sv
rtl/csr/gg_csr_cnt_cut_chk.sv
