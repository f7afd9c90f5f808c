[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --ignore-assertions -G SESSIONS=2 -G RING_BYTES=128 -G SOFTWARE_DEPTH=8 --top tmq_oe_decode_formal_dut rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv rtl/tmq_oe_decode_fifo.sv rtl/tmq_oe_decode.sv tmq_oe_decode_formal_dut.sv
read_slang -D SYNTHESIS -G SESSIONS=2 -G RING_BYTES=128 -G SOFTWARE_DEPTH=8 --top tmq_oe_decode_formal rtl/tmq_oe_pkg.sv tmq_oe_decode_formal.sv
prep -top tmq_oe_decode_formal
memory_map

[files]
rtl ../../rtl
tmq_oe_decode_formal_dut.sv
tmq_oe_decode_formal.sv
