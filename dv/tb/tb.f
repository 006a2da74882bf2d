-f rtl/gg.f
+incdir+dv/tb
dv/tb/gg_tb_if.sv
dv/tb/gg_tb_pkg.sv
dv/tb/gg_tb_merge.sv
dv/tb/gg_ats_mon.sv
dv/tb/gg_tas_mon.sv
dv/tb/gg_tb_tas_probe.sv
dv/tb/gg_tb_bm_probe.sv
dv/tb/tb_top.sv
dv/model/gg_model.c
dv/model/gg_model_frer.c
