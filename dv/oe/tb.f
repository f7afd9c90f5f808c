// Order-entry testbench in compile order, after the block's RTL list
+incdir+dv/oe/tests
dv/oe/exchange/tmq_oe_exchange_pkg.sv
dv/oe/model/tmq_oe_model_pkg.sv
dv/oe/tb/tmq_oe_tb_pkg.sv
dv/oe/tb/tmq_oe_request_source.sv
dv/oe/tb/tmq_oe_verdict_source.sv
dv/oe/tb/tmq_oe_sink.sv
dv/oe/tb/tmq_oe_mac_tx_sink.sv
dv/oe/tb/tmq_oe_mac_rx_driver.sv
dv/oe/tb/tmq_oe_props.sv
dv/common/tmq_axi_lite_master.sv
dv/oe/tb/tmq_oe_tb.sv
