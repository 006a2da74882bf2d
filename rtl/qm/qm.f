rtl/qm/gg_qm_pkg.sv
rtl/qm/gg_qm_cfg.sv
rtl/qm/gg_qm_admit.sv
rtl/qm/gg_qm_freelist.sv
rtl/qm/gg_qm_mintree.sv
rtl/qm/gg_qm_cut.sv
rtl/qm/gg_qm_queues.sv
rtl/qm/gg_qm.sv
rtl/qm/gg_qm_chk.sv
