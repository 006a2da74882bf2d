[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 16
cover: mode cover
cover: depth 12

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --top formal_bm_cut -f cut_read_order.f
prep -top formal_bm_cut
memory_map
chformal -lower
async2sync
opt_clean
sim -clock clk -n 4097 -w formal_bm_cut

[files]
cut_read_order.f
