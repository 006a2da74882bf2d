[tasks]
prove
cover
reuse
reuse_cover

[options]
prove: mode bmc
prove: depth 12
cover: mode cover
cover: depth 12
reuse: mode bmc
reuse: depth 16
reuse_cover: mode cover
reuse_cover: depth 12

[engines]
prove: abc bmc3
reuse: abc bmc3
cover: smtbmc yices
reuse_cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top formal_bm -f cell_conservation.f
cover: read_slang -D FORMAL --top formal_bm -f cell_conservation.f
reuse: read_slang -D FORMAL -D WARM_START --top formal_bm -f cell_conservation.f
reuse_cover: read_slang -D FORMAL -D WARM_START --top formal_bm -f cell_conservation.f
prep -top formal_bm
memory_map
chformal -lower
async2sync
opt_clean
prove: sim -clock clk -n 4097 -w formal_bm
cover: sim -clock clk -n 4097 -w formal_bm
reuse: sim -clock clk -n 4222 -w formal_bm
reuse_cover: sim -clock clk -n 4222 -w formal_bm

[files]
cell_conservation.f
