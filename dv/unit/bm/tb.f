-f rtl/gg.f
dv/unit/bm/bm_model.sv
dv/unit/bm/tb_bm.sv
