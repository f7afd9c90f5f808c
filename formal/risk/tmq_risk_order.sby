[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --ignore-assertions -G INSTRUMENTS=2 -G REQUEST_DEPTH=2 -G ACK_DEPTH=2 -G FILL_DEPTH=2 --top tmq_risk_formal_dut -f rtl/tmq_risk.f tmq_risk_formal_dut.sv
# Drive commands from the harness and cut the output unit, so that conversions and returned
# credits are free. Nothing past intake reaches a property, so the other units fall away.
cutpoint tmq_risk_formal_dut/w:u_top.u_config.cmd_valid_o
cutpoint tmq_risk_formal_dut/w:u_top.u_config.cmd_o
cutpoint tmq_risk_formal_dut/w:u_top.u_config.kill_o
cutpoint tmq_risk_formal_dut/a:src=*tmq_risk_output.sv*
cutpoint tmq_risk_formal_dut/a:src=*tmq_risk_output_fifo.sv*
read_slang -D SYNTHESIS -G INSTRUMENTS=2 -G REQUEST_DEPTH=2 -G ACK_DEPTH=2 -G FILL_DEPTH=2 --top tmq_risk_order_formal rtl/tmq_risk_pkg.sv rtl/tmq_risk_state_pkg.sv tmq_risk_order_formal.sv
prep -top tmq_risk_order_formal

[files]
rtl ../../rtl
tmq_risk_formal_dut.sv
tmq_risk_order_formal.sv
