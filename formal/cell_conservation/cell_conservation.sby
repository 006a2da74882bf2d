[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top formal_bm -f cell_conservation.f
prep -top formal_bm
memory_map
chformal -lower
async2sync
opt_clean
sim -clock clk -n 4097 -w formal_bm

[files]
cell_conservation.f
