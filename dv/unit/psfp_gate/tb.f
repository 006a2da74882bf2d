rtl/gg_pkg.sv
-f rtl/models/models.f
rtl/common/gg_ram_1p.sv
rtl/common/gg_ram_1p_tile.sv
rtl/common/gg_ram_1r1w.sv
rtl/common/gg_gcl.sv
rtl/psfp/gg_psfp_pkg.sv
rtl/psfp/gg_psfp_gate.sv
dv/unit/psfp_gate/tb_psfp_gate.sv
