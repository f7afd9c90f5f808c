[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 22
cover: mode cover
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --ignore-assertions -G INSTRUMENTS=1 -G SESSIONS=1 -G QUEUE_DEPTH=4 -G REPORT_DEPTH=4 -G VERDICT_DEPTH=2 --top tmq_oe_orders_formal_dut rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv rtl/tmq_oe_orders_reports.sv rtl/tmq_oe_orders_pipe.sv rtl/tmq_oe_orders.sv tmq_oe_orders_formal_dut.sv
read_slang -D SYNTHESIS -G INSTRUMENTS=1 -G SESSIONS=1 -G QUEUE_DEPTH=4 -G REPORT_DEPTH=4 -G VERDICT_DEPTH=2 -G CHECK=1 --top tmq_oe_orders_formal rtl/tmq_oe_pkg.sv tmq_oe_orders_formal.sv
prep -top tmq_oe_orders_formal
memory_map

[files]
rtl ../../rtl
tmq_oe_orders_formal_dut.sv
tmq_oe_orders_formal.sv
