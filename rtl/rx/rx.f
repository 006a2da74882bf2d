rtl/rx/gg_rx.sv
