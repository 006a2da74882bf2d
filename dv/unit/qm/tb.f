-f rtl/gg.f
dv/unit/qm/tb_qm_cut.sv
