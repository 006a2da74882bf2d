-f rtl/gg.f
dv/unit/frer/frer_model.sv
dv/unit/frer/tb_frer.sv
