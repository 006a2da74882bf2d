rtl/gg_pkg.sv
rtl/common/gg_fifo.sv
rtl/common/gg_rr_arb.sv
rtl/common/gg_ram_1p.sv
rtl/common/gg_ram_1r1w.sv
-f rtl/bm/bm.f
formal/cell_conservation/gg_bm_shadow.sv
formal/cell_conservation/formal_bm.sv
formal/cell_conservation/tb_cell_conservation.sv
