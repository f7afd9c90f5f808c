[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 14
cover: mode cover
cover: depth 30

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --ignore-assertions -G SESSIONS=2 -G QUEUE_DEPTH=4 --top tmq_oe_sendq_formal_dut rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv rtl/tmq_ram_1rw.sv rtl/tmq_oe_sendq_query.sv rtl/tmq_oe_sendq_stream.sv rtl/tmq_oe_sendq.sv tmq_oe_sendq_formal_dut.sv
read_slang -D SYNTHESIS -G SESSIONS=2 -G QUEUE_DEPTH=4 --top tmq_oe_sendq_formal rtl/tmq_oe_pkg.sv tmq_oe_sendq_formal.sv
prep -top tmq_oe_sendq_formal
memory_map

[files]
rtl ../../rtl
tmq_oe_sendq_formal_dut.sv
tmq_oe_sendq_formal.sv
