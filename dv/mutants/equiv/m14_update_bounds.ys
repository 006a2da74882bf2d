# Shaper update equal to the mutant under the configuration bounds
read_slang @GOLD@/rtl/gg_pkg.sv @GOLD@/rtl/ats/gg_ats_update.sv --top gg_ats_update
hierarchy -top gg_ats_update
proc
rename gg_ats_update gold
design -stash gold
read_slang @GATE@/rtl/gg_pkg.sv @GATE@/rtl/ats/gg_ats_update.sv --top gg_ats_update
hierarchy -top gg_ats_update
proc
rename gg_ats_update gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_verilog -sv -formal @EQUIV@/m14_update_bounds.sv
hierarchy -top m14_update_bounds
proc
chformal -lower
flatten
opt_clean
sat -prove-asserts -set-assumes -verify
