// Risk gate testbench in compile order, after the gate's RTL list
+incdir+dv/risk/tests
dv/risk/model/tmq_risk_model_pkg.sv
dv/risk/tb/tmq_risk_tb_pkg.sv
dv/risk/tb/tmq_risk_source.sv
dv/risk/tb/tmq_risk_order_entry.sv
dv/risk/tb/tmq_risk_sink.sv
dv/risk/tb/tmq_risk_props.sv
dv/common/tmq_axi_lite_master.sv
dv/risk/tb/tmq_risk_tb.sv
