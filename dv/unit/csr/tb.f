rtl/gg_pkg.sv
-f rtl/models/models.f
rtl/common/gg_rst_sync.sv
rtl/common/gg_ram_1r1w.sv
rtl/common/gg_fifo.sv
rtl/common/gg_rr_arb.sv
-f rtl/tb/tb.f
-f rtl/csr/csr.f
dv/unit/csr/tb_csr.sv
