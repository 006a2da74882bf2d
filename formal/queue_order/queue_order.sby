[options]
mode bmc
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top formal_qm -f queue_order.f
hierarchy -top formal_qm
proc
flatten
opt_clean
memory -nomap
opt -fast
chformal -lower
opt_clean
sim -clock clk -n 16 -w formal_qm
setattr -set init 13'b1000000000000 w:dut.init_count_q
setattr -set init 1'b1 w:dut.init_done_q

[files]
queue_order.f
