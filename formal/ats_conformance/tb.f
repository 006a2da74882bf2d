rtl/gg_pkg.sv
-f rtl/models/models.f
rtl/common/gg_fifo.sv
rtl/common/gg_rr_arb.sv
rtl/common/gg_ram_1p.sv
rtl/common/gg_ram_1p_tile.sv
rtl/common/gg_ram_1r1w.sv
-f rtl/ats/ats.f
formal/ats_conformance/gg_ats_shadow.sv
formal/ats_conformance/formal_ats.sv
formal/ats_conformance/tb_ats_conformance.sv
