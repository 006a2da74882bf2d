-f rtl/gg.f
dv/unit/common/tb_fifo_arb.sv
