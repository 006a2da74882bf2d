rtl/qm/gg_qm.sv
