# Stream gates equal to the mutant at their ports, with the shared engines and
# the list macros boxed.
# The admin read register may differ, as it is read only after a real read.
# The port view_gate is renamed, as its name collides with the copy of view.
read_slang @GOLD@/rtl/gg_pkg.sv @GOLD@/rtl/psfp/gg_psfp_pkg.sv @EQUIV@/gate_engine_box.sv @GOLD@/rtl/common/gg_ram_1r1w.sv @GOLD@/rtl/psfp/gg_psfp_gate.sv --top gg_psfp_gate
hierarchy -top gg_psfp_gate
proc
flatten
memory
async2sync
opt_clean
rename gg_psfp_gate gold
cd gold
rename view_gate view_select
cd ..
design -stash gold
read_slang @GATE@/rtl/gg_pkg.sv @GATE@/rtl/psfp/gg_psfp_pkg.sv @EQUIV@/gate_engine_box.sv @GATE@/rtl/common/gg_ram_1r1w.sv @GATE@/rtl/psfp/gg_psfp_gate.sv --top gg_psfp_gate
hierarchy -top gg_psfp_gate
proc
flatten
memory
async2sync
opt_clean
rename gg_psfp_gate gate
cd gate
rename view_gate view_select
cd ..
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist @EQUIV@/m08_gate_admin_read.blacklist gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_status -assert
