[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: abc bmc3
cover: smtbmc yices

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
