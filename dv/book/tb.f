// Builder testbench in compile order, after the builder's RTL list
+incdir+dv/book/tests
dv/book/model/tmq_book_model_pkg.sv
dv/book/tb/tmq_book_tb_pkg.sv
dv/book/tb/tmq_book_feed.sv
dv/book/tb/tmq_book_sink.sv
dv/common/tmq_axi_lite_master.sv
dv/book/tb/tmq_book_tb.sv
