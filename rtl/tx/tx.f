rtl/tx/gg_tx_pkg.sv
rtl/tx/gg_txsel_pkg.sv
rtl/tx/gg_tx_unpack.sv
rtl/tx/gg_tx_vlan.sv
rtl/tx/gg_tx_intake.sv
rtl/tx/gg_tx_cut.sv
rtl/tx/gg_tx_size.sv
rtl/tx/gg_tx_read.sv
rtl/tx/gg_tx_stamp.sv
rtl/tx/gg_tx.sv
rtl/tx/gg_txsel_cbs.sv
rtl/tx/gg_txsel_walk.sv
rtl/tx/gg_txsel_tas.sv
rtl/tx/gg_txsel_wire.sv
rtl/tx/gg_txsel_rate.sv
rtl/tx/gg_txsel_preempt.sv
rtl/tx/gg_txsel_judge.sv
rtl/tx/gg_txsel_commit.sv
rtl/tx/gg_txsel_credit.sv
rtl/tx/gg_txsel_wire_end.sv
rtl/tx/gg_txsel.sv
rtl/tx/gg_tx_chk.sv
rtl/tx/gg_tx_vlan_chk.sv
rtl/tx/gg_txsel_chk.sv
rtl/tx/gg_txsel_tas_chk.sv
