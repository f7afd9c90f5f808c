# Row 86 of the mutation table: the limit RAM is also read for commands and idle cycles
# The units' own assertions are cut from both copies, because read_slang refuses their
# implications, and the harness's assertions must not be ignored.

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- sed -e '/^ *\/\/ Events wait for the sweep/,/^endmodule/{/^endmodule/!d}' tmq_risk_limits.sv > original.sv
exec -expect-return 0 -- sed -e 's/^module tmq_risk_limits$/module tmq_risk_limits_mutant/' -e 's/assign ram_re = event_i.valid && event_i.kind/assign ram_re = event_i.valid || event_i.kind/' original.sv > mutant.sv
exec -expect-return 1 -- cmp -s original.sv mutant.sv
exec -expect-return 0 -- sed -e '/^ *\/\/ Address range/,/^endmodule/{/^endmodule/!d}' tmq_ram_1r1w.sv > ram.sv
read_slang -D SYNTHESIS tmq_risk_pkg.sv tmq_ram_pkg.sv ram.sv original.sv mutant.sv tmq_risk_limit_read_miter.sv --top tmq_risk_limit_read_miter
prep -top tmq_risk_limit_read_miter
async2sync
flatten

[files]
../../../rtl/tmq_risk_pkg.sv
../../../rtl/tmq_ram_pkg.sv
../../../rtl/tmq_ram_1r1w.sv
../../../rtl/tmq_risk_limits.sv
tmq_risk_limit_read_miter.sv
