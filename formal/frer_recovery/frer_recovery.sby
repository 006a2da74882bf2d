[tasks]
prove
cover

[options]
prove: mode bmc
cover: mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top formal_frer -f frer_recovery.f
prep -top formal_frer
chformal -lower
opt_clean
sim -clock clk -n 12 -w formal_frer
setattr -set init 12'b0 w:dut.init_count
setattr -set init 1'b1 w:dut.init_done_q

[files]
frer_recovery.f
