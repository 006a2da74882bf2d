# Queue manager tables equal to the mutant. The wider index check lets one
# more write through, but it lands beyond the port array and changes nothing.
read_slang @GOLD@/rtl/gg_pkg.sv @GOLD@/rtl/qm/gg_qm_pkg.sv @GOLD@/rtl/qm/gg_qm_cfg.sv --top gg_qm_cfg
hierarchy -top gg_qm_cfg
proc
async2sync
opt_clean
rename gg_qm_cfg gold
design -stash gold
read_slang @GATE@/rtl/gg_pkg.sv @GATE@/rtl/qm/gg_qm_pkg.sv @GATE@/rtl/qm/gg_qm_cfg.sv --top gg_qm_cfg
hierarchy -top gg_qm_cfg
proc
async2sync
opt_clean
rename gg_qm_cfg gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist @EQUIV@/m03_qm_port_index.blacklist gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
