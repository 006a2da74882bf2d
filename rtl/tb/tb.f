rtl/tb/gg_tb_ts_fifo.sv
rtl/tb/gg_tb.sv
rtl/tb/gg_tb_chk.sv
