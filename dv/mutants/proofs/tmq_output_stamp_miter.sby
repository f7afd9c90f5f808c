# Row 4 of the mutation table: the release stamp counts down instead of up
# The unit's own assertions are cut from both copies, because read_slang refuses their
# implications, and the harness's assertions must not be ignored.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- sed -e '/^ *\/\/ Check the port stream rules/,/^endmodule/{/^endmodule/!d}' tmq_decision_output.sv > original.sv
exec -expect-return 0 -- sed -e 's/^module tmq_decision_output$/module tmq_decision_output_mutant/' -e 's/stamp_q <= stamp_q + STAMP_W/stamp_q <= stamp_q - STAMP_W/' original.sv > mutant.sv
exec -expect-return 1 -- cmp -s original.sv mutant.sv
read_slang -D SYNTHESIS tmq_pkg.sv tmq_decision_pkg.sv original.sv mutant.sv tmq_output_stamp_miter.sv --top tmq_output_stamp_miter
prep -top tmq_output_stamp_miter
async2sync
flatten

[files]
../../../rtl/tmq_pkg.sv
../../../rtl/tmq_decision_pkg.sv
../../../rtl/tmq_decision_output.sv
tmq_output_stamp_miter.sv
