[tasks]
prove
pdr
pdr8
pdr13
cover
cover8

[options]
prove: mode bmc
pdr: mode prove
pdr8: mode prove
pdr13: mode prove
cover: mode cover
cover8: mode cover
depth 24

[engines]
prove: smtbmc yices
pdr: abc pdr
pdr8: abc pdr
pdr13: abc pdr
cover: smtbmc yices
cover8: smtbmc yices

[script]
prove: read_slang -D FORMAL --top formal_sched -G NUM_SRC=5 -f read_bound.f
pdr: read_slang -D FORMAL --top formal_sched -G NUM_SRC=5 -f read_bound.f
cover: read_slang -D FORMAL --top formal_sched -G NUM_SRC=5 -f read_bound.f
pdr8: read_slang -D FORMAL --top formal_sched -G NUM_SRC=8 -f read_bound.f
pdr13: read_slang -D FORMAL --top formal_sched -G NUM_SRC=13 -G EN_CUT=0 -f read_bound.f
cover8: read_slang -D FORMAL --top formal_sched -G NUM_SRC=8 -G EN_CUT=0 -f read_bound.f
prep -top formal_sched
chformal -lower
async2sync
opt_clean

[files]
read_bound.f
