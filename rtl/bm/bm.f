rtl/bm/gg_bm_sched.sv
rtl/bm/gg_bm_admit.sv
rtl/bm/gg_bm.sv
rtl/bm/gg_bm_chk.sv
