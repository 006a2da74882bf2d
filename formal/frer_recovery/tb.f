-f rtl/gg.f
formal/frer_recovery/gg_frer_shadow.sv
formal/frer_recovery/formal_frer.sv
formal/frer_recovery/tb_frer_recovery.sv
