[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --ignore-assertions -G INSTRUMENTS=2 -G REQUEST_DEPTH=2 -G ACK_DEPTH=2 -G FILL_DEPTH=2 --top tmq_risk_formal_dut -f rtl/tmq_risk.f tmq_risk_formal_dut.sv
# Drive commands and the kill register from the harness, and leave the stateless check results,
# the open notional and the rate bucket free, because no property here depends on which requests
# pass. Cutting the last two by their source files removes the release multipliers.
cutpoint tmq_risk_formal_dut/w:u_top.u_config.cmd_valid_o
cutpoint tmq_risk_formal_dut/w:u_top.u_config.cmd_o
cutpoint tmq_risk_formal_dut/w:u_top.u_config.kill_o
cutpoint tmq_risk_formal_dut/w:u_top.u_limits.check_o
cutpoint tmq_risk_formal_dut/a:src=*tmq_risk_state_release.sv*
cutpoint tmq_risk_formal_dut/a:src=*tmq_risk_state_bucket.sv*
read_slang -D SYNTHESIS -G INSTRUMENTS=2 -G REQUEST_DEPTH=2 -G ACK_DEPTH=2 -G FILL_DEPTH=2 --top tmq_risk_fifo_formal rtl/tmq_risk_pkg.sv rtl/tmq_risk_state_pkg.sv tmq_risk_formal_credit.sv tmq_risk_fifo_formal.sv
prep -top tmq_risk_fifo_formal

[files]
rtl ../../rtl
tmq_risk_formal_dut.sv
tmq_risk_formal_credit.sv
tmq_risk_fifo_formal.sv
