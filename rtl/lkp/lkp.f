rtl/lkp/gg_lkp.sv
