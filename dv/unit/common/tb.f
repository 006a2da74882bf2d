-f rtl/gg.f
dv/unit/common/tb_ram_1r1w_case.sv
dv/unit/common/tb_ram.sv
