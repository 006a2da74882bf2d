# Time base equal to the mutant, the timestamp FIFOs boxed
read_slang @GOLD@/rtl/gg_pkg.sv @EQUIV@/tb_fifo_box.sv @GOLD@/rtl/tb/gg_tb.sv --top gg_tb
hierarchy -top gg_tb
proc
async2sync
opt_clean
rename gg_tb gold
design -stash gold
read_slang @GATE@/rtl/gg_pkg.sv @EQUIV@/tb_fifo_box.sv @GATE@/rtl/tb/gg_tb.sv --top gg_tb
hierarchy -top gg_tb
proc
async2sync
opt_clean
rename gg_tb gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
