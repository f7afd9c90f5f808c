[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 24
cover: mode cover
cover: depth 30

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --ignore-assertions -G RING_BYTES=128 --top tmq_oe_session_formal_dut rtl/tmq_oe_pkg.sv rtl/tmq_oe_session_timer.sv rtl/tmq_oe_session_limits.sv rtl/tmq_oe_session_receive.sv rtl/tmq_oe_session_tcp.sv rtl/tmq_oe_session.sv tmq_oe_session_formal_dut.sv
read_slang -D SYNTHESIS -G RING_BYTES=128 -G CHECK=0 --top tmq_oe_session_formal rtl/tmq_oe_pkg.sv tmq_oe_session_formal.sv
prep -top tmq_oe_session_formal
memory_map

[files]
rtl ../../rtl
tmq_oe_session_formal_dut.sv
tmq_oe_session_formal.sv
