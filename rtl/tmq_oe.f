// Order-entry engine RTL in compile order
rtl/tmq_oe_pkg.sv
rtl/tmq_ram_pkg.sv
rtl/tmq_ram_1r1w.sv
rtl/tmq_ram_1rw.sv
rtl/tmq_reset_sync.sv
rtl/tmq_oe_config_counters.sv
rtl/tmq_oe_config.sv
rtl/tmq_oe_buffers.sv
rtl/tmq_oe_decode_fifo.sv
rtl/tmq_oe_decode.sv
rtl/tmq_oe_orders_reports.sv
rtl/tmq_oe_orders_pipe.sv
rtl/tmq_oe_orders.sv
rtl/tmq_oe_sendq_query.sv
rtl/tmq_oe_sendq_stream.sv
rtl/tmq_oe_sendq.sv
rtl/tmq_oe_tx_stage.sv
rtl/tmq_oe_tx_beats.sv
rtl/tmq_oe_tx.sv
rtl/tmq_oe_session_timer.sv
rtl/tmq_oe_session_limits.sv
rtl/tmq_oe_session_receive.sv
rtl/tmq_oe_session_tcp.sv
rtl/tmq_oe_session.sv
rtl/tmq_oe_rx_options.sv
rtl/tmq_oe_rx_assemble.sv
rtl/tmq_oe_rx.sv
rtl/tmq_oe_top.sv
