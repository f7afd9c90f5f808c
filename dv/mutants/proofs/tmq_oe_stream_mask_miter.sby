# Row 129 of the mutation table: the stream mask is set to ones instead of cleared at a frame's end
# The unit's own assertions are cut from both copies, because read_slang refuses their
# implications, and the harness's assertions must not be ignored.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- sed -e '/^ *\/\/ Frames never overlap/,/^endmodule/{/^endmodule/!d}' tmq_oe_sendq_stream.sv > original.sv
exec -expect-return 0 -- sed -e 's/^module tmq_oe_sendq_stream$/module tmq_oe_sendq_stream_mutant/' -e "s/^      mask_q   <= '0;$/      mask_q   <= '1;/" original.sv > mutant.sv
exec -expect-return 1 -- cmp -s original.sv mutant.sv
read_slang -D SYNTHESIS tmq_oe_pkg.sv original.sv mutant.sv tmq_oe_stream_mask_miter.sv --top tmq_oe_stream_mask_miter
prep -top tmq_oe_stream_mask_miter
async2sync
flatten

[files]
../../../rtl/tmq_oe_pkg.sv
../../../rtl/tmq_oe_sendq_stream.sv
tmq_oe_stream_mask_miter.sv
