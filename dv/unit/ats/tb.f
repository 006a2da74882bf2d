-f rtl/gg.f
dv/unit/ats/ats_model.sv
dv/unit/ats/tb_ats.sv
