rtl/gg_pkg.sv
-f rtl/models/models.f
rtl/common/gg_ram_1p.sv
rtl/common/gg_ram_1p_tile.sv
rtl/common/gg_ram_1r1w.sv
rtl/common/gg_fifo.sv
-f rtl/psfp/psfp.f
dv/unit/psfp_merge/tb_psfp_merge.sv
