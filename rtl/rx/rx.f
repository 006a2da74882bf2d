rtl/rx/gg_rx_cut.sv
rtl/rx/gg_rx.sv
rtl/rx/gg_rx_chk.sv
