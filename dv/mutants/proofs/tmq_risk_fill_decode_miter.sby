# Row 93 of the mutation table: a fill event decoded from all ones instead of all zeros
# The units' own assertions are cut from every copy, because read_slang refuses their
# implications, and the harness's assertions must not be ignored.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- sed -i -e '/^ *assert property/,/^endmodule/{/^endmodule/!d}' tmq_risk_intake.sv tmq_risk_limits.sv tmq_risk_state.sv tmq_risk_state_commit.sv tmq_risk_state_bucket.sv tmq_risk_state_release.sv tmq_ram_1r1w.sv
exec -expect-return 0 -- sed -e 's/^module tmq_risk_intake$/module tmq_risk_intake_mutant/' -e "s/^    decode               = '0;$/    decode               = '1;/" tmq_risk_intake.sv > mutant.sv
exec -expect-return 1 -- cmp -s tmq_risk_intake.sv mutant.sv
exec -expect-return 0 -- grep -q "^    decode               = '1;$" mutant.sv
read_slang -D SYNTHESIS tmq_risk_pkg.sv tmq_ram_pkg.sv tmq_ram_1r1w.sv tmq_risk_intake.sv mutant.sv tmq_risk_limits.sv tmq_risk_state_pkg.sv tmq_risk_state_commit.sv tmq_risk_state_release.sv tmq_risk_state_bucket.sv tmq_risk_state.sv tmq_risk_fill_decode_miter.sv --top tmq_risk_fill_decode_miter
prep -top tmq_risk_fill_decode_miter
async2sync
flatten
cutpoint w:*.partial_low_low_q w:*.partial_low_high_q w:*.partial_high_low_q w:*.partial_high_high_q
cutpoint w:*.live_partial_q w:*.flight_partial_q

[files]
../../../rtl/tmq_risk_pkg.sv
../../../rtl/tmq_ram_pkg.sv
../../../rtl/tmq_ram_1r1w.sv
../../../rtl/tmq_risk_intake.sv
../../../rtl/tmq_risk_limits.sv
../../../rtl/tmq_risk_state_pkg.sv
../../../rtl/tmq_risk_state_commit.sv
../../../rtl/tmq_risk_state_release.sv
../../../rtl/tmq_risk_state_bucket.sv
../../../rtl/tmq_risk_state.sv
tmq_risk_fill_decode_miter.sv
