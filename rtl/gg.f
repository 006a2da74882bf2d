rtl/gg_pkg.sv
-f rtl/models/models.f
rtl/common/gg_rst_sync.sv
rtl/common/gg_ram_1p.sv
rtl/common/gg_ram_1p_tile.sv
rtl/common/gg_ram_1r1w.sv
rtl/common/gg_fifo.sv
rtl/common/gg_rr_arb.sv
rtl/common/gg_gcl.sv
-f rtl/tb/tb.f
-f rtl/csr/csr.f
-f rtl/rx/rx.f
-f rtl/bm/bm.f
-f rtl/psfp/psfp.f
-f rtl/frer/frer.f
-f rtl/lkp/lkp.f
-f rtl/ats/ats.f
-f rtl/qm/qm.f
-f rtl/tx/tx.f
rtl/gg_top.sv
