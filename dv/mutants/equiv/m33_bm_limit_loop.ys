# Buffer manager equal to the mutant, the RAMs boxed. The extra pass of the
# limit loop writes past the last port and changes no register.
read_slang @EQUIV@/ram_boxes.sv @GOLD@/rtl/gg_pkg.sv @GOLD@/rtl/common/gg_fifo.sv @GOLD@/rtl/common/gg_rr_arb.sv @GOLD@/rtl/bm/gg_bm_sched.sv @GOLD@/rtl/bm/gg_bm_admit.sv @GOLD@/rtl/bm/gg_bm.sv --top gg_bm
hierarchy -top gg_bm
proc
flatten
memory
async2sync
opt_clean
rename gg_bm gold
design -stash gold
read_slang @EQUIV@/ram_boxes.sv @GATE@/rtl/gg_pkg.sv @GATE@/rtl/common/gg_fifo.sv @GATE@/rtl/common/gg_rr_arb.sv @GATE@/rtl/bm/gg_bm_sched.sv @GATE@/rtl/bm/gg_bm_admit.sv @GATE@/rtl/bm/gg_bm.sv --top gg_bm
hierarchy -top gg_bm
proc
flatten
memory
async2sync
opt_clean
rename gg_bm gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
