rtl/tb/gg_tb.sv
