rtl/gg_pkg.sv
rtl/common/gg_fifo.sv
rtl/common/gg_rr_arb.sv
rtl/common/gg_ram_1p.sv
rtl/common/gg_ram_1r1w.sv
-f rtl/bm/bm.f
formal/cut_read_order/formal_bm_cut.sv
formal/cut_read_order/tb_cut_read_order.sv
