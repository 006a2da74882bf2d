# Op scheduler with cut-through equal to the mutant. The extra pass of the
# grant loop reads past the last source, which no grant vector has.
read_slang @GOLD@/rtl/gg_pkg.sv @GOLD@/rtl/common/gg_rr_arb.sv @GOLD@/rtl/bm/gg_bm_sched.sv --top gg_bm_sched -G EN_CUT=1 -G NUM_PORTS=13 -G NUM_SRC=17
hierarchy -top gg_bm_sched
proc
flatten
memory
async2sync
opt_clean
rename gg_bm_sched gold
design -stash gold
read_slang @GATE@/rtl/gg_pkg.sv @GATE@/rtl/common/gg_rr_arb.sv @GATE@/rtl/bm/gg_bm_sched.sv --top gg_bm_sched -G EN_CUT=1 -G NUM_PORTS=13 -G NUM_SRC=17
hierarchy -top gg_bm_sched
proc
flatten
memory
async2sync
opt_clean
rename gg_bm_sched gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
