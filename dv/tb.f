// Testbench in compile order, after the RTL list
+incdir+dv/tests
dv/model/tmq_model_pkg.sv
dv/tb/tmq_scoreboard.sv
dv/tb/tmq_tb_pkg.sv
dv/tb/tmq_book_source.sv
dv/tb/tmq_fill_source.sv
dv/tb/tmq_request_sink.sv
dv/tb/tmq_order_entry.sv
dv/tb/tmq_axi_master.sv
dv/tb/tmq_tb.sv
