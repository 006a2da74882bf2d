rtl/psfp/gg_psfp_pkg.sv
rtl/psfp/gg_psfp_merge.sv
rtl/psfp/gg_psfp_filter.sv
rtl/psfp/gg_psfp_gate_place.sv
rtl/psfp/gg_psfp_gate_fetch.sv
rtl/psfp/gg_psfp_gate.sv
rtl/psfp/gg_psfp_meter.sv
rtl/psfp/gg_psfp.sv
rtl/psfp/gg_psfp_chk.sv
rtl/psfp/gg_psfp_gate_chk.sv
