rtl/psfp/gg_psfp_pkg.sv
-f rtl/frer/frer.f
