rtl/bm/gg_bm.sv
