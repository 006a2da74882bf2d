rtl/psfp/gg_psfp.sv
