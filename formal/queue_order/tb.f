rtl/gg_pkg.sv
-f rtl/models/models.f
rtl/common/gg_fifo.sv
rtl/common/gg_rr_arb.sv
rtl/common/gg_ram_1p.sv
rtl/common/gg_ram_1p_tile.sv
rtl/common/gg_ram_1r1w.sv
-f rtl/qm/qm.f
formal/queue_order/gg_qm_shadow.sv
formal/queue_order/formal_qm.sv
formal/queue_order/tb_queue_order.sv
formal/queue_order/formal_qm_queues.sv
formal/queue_order/tb_queue_fifo.sv
