rtl/tx/gg_tx.sv
rtl/tx/gg_txsel.sv
