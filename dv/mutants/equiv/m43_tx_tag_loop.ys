# Tag edit equal to the mutant: the extra loop pass finds no tag unit, because a copy gains at most five
read_slang @GOLD@/rtl/gg_pkg.sv @GOLD@/rtl/tx/gg_tx_pkg.sv @GOLD@/rtl/tx/gg_tx_vlan.sv --top gg_tx_vlan
hierarchy -top gg_tx_vlan
proc
flatten
memory
async2sync
opt_clean
rename gg_tx_vlan gold
design -stash gold
read_slang @GATE@/rtl/gg_pkg.sv @GATE@/rtl/tx/gg_tx_pkg.sv @GATE@/rtl/tx/gg_tx_vlan.sv --top gg_tx_vlan
hierarchy -top gg_tx_vlan
proc
flatten
memory
async2sync
opt_clean
rename gg_tx_vlan gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
