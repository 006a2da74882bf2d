-f rtl/gg.f
dv/unit/common/tb_ram.sv
