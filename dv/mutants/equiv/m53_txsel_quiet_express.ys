# Selector of a port without preemption equal to the mutant, the list RAM
# boxed. The express quiet flag feeds only the commit term of an active port,
# and such a port is never active, because active_q is loaded with PMAC.
read_slang @EQUIV@/ram_boxes.sv @GOLD@/rtl/gg_pkg.sv @GOLD@/rtl/tx/gg_tx_pkg.sv @GOLD@/rtl/tx/gg_txsel_pkg.sv @GOLD@/rtl/common/gg_gcl.sv @GOLD@/rtl/tx/gg_txsel_cbs.sv @GOLD@/rtl/tx/gg_txsel_walk.sv @GOLD@/rtl/tx/gg_txsel_tas.sv @GOLD@/rtl/tx/gg_txsel_wire.sv @GOLD@/rtl/tx/gg_txsel_rate.sv @GOLD@/rtl/tx/gg_txsel_preempt.sv @GOLD@/rtl/tx/gg_txsel_judge.sv @GOLD@/rtl/tx/gg_txsel_commit.sv @GOLD@/rtl/tx/gg_txsel_credit.sv @GOLD@/rtl/tx/gg_txsel_wire_end.sv @GOLD@/rtl/tx/gg_txsel.sv --top gg_txsel -G PMAC=0
hierarchy -top gg_txsel
proc
flatten
memory
async2sync
opt_clean
rename gg_txsel gold
design -stash gold
read_slang @EQUIV@/ram_boxes.sv @GATE@/rtl/gg_pkg.sv @GATE@/rtl/tx/gg_tx_pkg.sv @GATE@/rtl/tx/gg_txsel_pkg.sv @GATE@/rtl/common/gg_gcl.sv @GATE@/rtl/tx/gg_txsel_cbs.sv @GATE@/rtl/tx/gg_txsel_walk.sv @GATE@/rtl/tx/gg_txsel_tas.sv @GATE@/rtl/tx/gg_txsel_wire.sv @GATE@/rtl/tx/gg_txsel_rate.sv @GATE@/rtl/tx/gg_txsel_preempt.sv @GATE@/rtl/tx/gg_txsel_judge.sv @GATE@/rtl/tx/gg_txsel_commit.sv @GATE@/rtl/tx/gg_txsel_credit.sv @GATE@/rtl/tx/gg_txsel_wire_end.sv @GATE@/rtl/tx/gg_txsel.sv --top gg_txsel -G PMAC=0
hierarchy -top gg_txsel
proc
flatten
memory
async2sync
opt_clean
rename gg_txsel gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist @EQUIV@/m53_txsel_quiet_express.blacklist gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
