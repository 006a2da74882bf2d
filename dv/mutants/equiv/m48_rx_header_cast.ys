# Receive port equal to the mutant: the header length sum keeps its width
read_slang @GOLD@/rtl/gg_pkg.sv @GOLD@/rtl/common/gg_fifo.sv @GOLD@/rtl/rx/gg_rx_cut.sv @GOLD@/rtl/rx/gg_rx.sv --top gg_rx
hierarchy -top gg_rx
proc
flatten
memory
async2sync
opt_clean
rename gg_rx gold
design -stash gold
read_slang @GATE@/rtl/gg_pkg.sv @GATE@/rtl/common/gg_fifo.sv @GATE@/rtl/rx/gg_rx_cut.sv @GATE@/rtl/rx/gg_rx.sv --top gg_rx
hierarchy -top gg_rx
proc
flatten
memory
async2sync
opt_clean
rename gg_rx gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
