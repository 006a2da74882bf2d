rtl/ats/gg_ats.sv
