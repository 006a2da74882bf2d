rtl/ats/gg_ats_mul.sv
rtl/ats/gg_ats_update.sv
rtl/ats/gg_ats_step.sv
rtl/ats/gg_ats_port_group.sv
rtl/ats/gg_ats_decode.sv
rtl/ats/gg_ats.sv
rtl/ats/gg_ats_chk.sv
