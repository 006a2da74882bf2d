rtl/gg_pkg.sv
-f rtl/models/models.f
rtl/common/gg_ram_1p.sv
rtl/common/gg_ram_1p_tile.sv
rtl/common/gg_ram_1r1w.sv
rtl/common/gg_fifo.sv
rtl/psfp/gg_psfp_pkg.sv
rtl/psfp/gg_psfp_filter.sv
rtl/psfp/gg_psfp_gate_place.sv
rtl/psfp/gg_psfp_gate_fetch.sv
rtl/psfp/gg_psfp_gate.sv
rtl/psfp/gg_psfp_gate_chk.sv
dv/unit/psfp_gate/tb_psfp_gate.sv
