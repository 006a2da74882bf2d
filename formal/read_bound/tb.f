-f rtl/gg.f
formal/read_bound/formal_sched.sv
formal/read_bound/tb_read_bound.sv
