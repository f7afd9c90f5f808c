[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 17

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --ignore-assertions -G INSTRUMENTS=2 -G REQUEST_DEPTH=2 -G ACK_DEPTH=2 -G FILL_DEPTH=2 --top tmq_risk_formal_dut -f rtl/tmq_risk.f tmq_risk_formal_dut.sv
# Drive commands from the harness, and leave the open notional, the rate bucket and the order
# notional free, because they can only refuse requests. Cutting the first two by their source
# files and every multiplier removes the products. The output unit is cut as well, because the
# property is checked at the decision, so kill conversions are free.
cutpoint tmq_risk_formal_dut/w:u_top.u_config.cmd_valid_o
cutpoint tmq_risk_formal_dut/w:u_top.u_config.cmd_o
cutpoint tmq_risk_formal_dut/a:src=*tmq_risk_state_release.sv*
cutpoint tmq_risk_formal_dut/a:src=*tmq_risk_state_bucket.sv*
cutpoint tmq_risk_formal_dut/t:$mul
cutpoint tmq_risk_formal_dut/a:src=*tmq_risk_output.sv*
cutpoint tmq_risk_formal_dut/a:src=*tmq_risk_output_fifo.sv*
read_slang -D SYNTHESIS -G INSTRUMENTS=2 -G REQUEST_DEPTH=2 -G ACK_DEPTH=2 -G FILL_DEPTH=2 --top tmq_risk_exposure_formal rtl/tmq_risk_pkg.sv rtl/tmq_risk_state_pkg.sv tmq_risk_exposure_formal.sv
prep -top tmq_risk_exposure_formal

[files]
rtl ../../rtl
tmq_risk_formal_dut.sv
tmq_risk_exposure_formal.sv
