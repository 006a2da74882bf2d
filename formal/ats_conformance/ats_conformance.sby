[tasks]
rule
readback

[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
rule: read_slang -D FORMAL --top formal_ats -f ats_conformance.f
readback: read_slang -D FORMAL -D READBACK --top formal_ats -f ats_conformance.f
prep -top formal_ats
chformal -lower
async2sync
opt_clean
sim -clock clk -n 4096 -w formal_ats

[files]
ats_conformance.f
