rtl/lkp/gg_lkp_pkg.sv
rtl/lkp/gg_lkp_stream.sv
rtl/lkp/gg_lkp_vlan.sv
rtl/lkp/gg_lkp_fdb.sv
rtl/lkp/gg_lkp.sv
rtl/lkp/gg_lkp_chk.sv
