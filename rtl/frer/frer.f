rtl/frer/gg_frer_pkg.sv
rtl/frer/gg_frer_update.sv
rtl/frer/gg_frer_recov.sv
rtl/frer/gg_frer_gen.sv
rtl/frer/gg_frer.sv
rtl/frer/gg_frer_chk.sv
