rtl/gg_pkg.sv
-f rtl/models/models.f
rtl/common/gg_ram_1r1w.sv
-f rtl/lkp/lkp.f
dv/unit/lkp/tb_lkp.sv
