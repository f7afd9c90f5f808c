# Row 120 of the mutation table: the removal pick defaults to the last session instead of the first
# Run from the repository root: eqy -f dv/mutants/proofs/tmq_oe_removal_pick.eqy -d build/mutants/eqy-120
# Both versions are read through tmq_oe_sendq_removal_view, which shows the removal event only
# while it is valid, because the orders unit reads it only then. The pick and the held event are
# renamed in the mutant, so that they stay unmatched and are proved together with that output.
# The RAM and the query and stream units are black boxes in both, because the change is outside
# them.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top tmq_oe_sendq_removal_view --blackboxed-module tmq_ram_1r1w --blackboxed-module tmq_oe_sendq_query --blackboxed-module tmq_oe_sendq_stream rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f rtl/macros.f rtl/tmq_oe_sendq_query.sv rtl/tmq_oe_sendq_stream.sv rtl/tmq_oe_sendq.sv dv/mutants/proofs/tmq_oe_sendq_removal_view.sv
prep -top tmq_oe_sendq_removal_view

[gate]
exec -expect-return 0 -- mkdir -p build/mutants/eqy-120-source
exec -expect-return 0 -- sed -e "s/^    pick_session = '0;$/    pick_session = '1;/" -e "s/\bpicked\b/picked_gate/g" -e "s/\bpick_session\b/pick_session_gate/g" -e "s/\bpick_index\b/pick_index_gate/g" -e "s/\bremoval_q\b/removal_q_gate/g" rtl/tmq_oe_sendq.sv > build/mutants/eqy-120-source/tmq_oe_sendq.sv
exec -expect-return 1 -- cmp -s rtl/tmq_oe_sendq.sv build/mutants/eqy-120-source/tmq_oe_sendq.sv
read_slang -D SYNTHESIS --ignore-assertions --top tmq_oe_sendq_removal_view --blackboxed-module tmq_ram_1r1w --blackboxed-module tmq_oe_sendq_query --blackboxed-module tmq_oe_sendq_stream rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f rtl/macros.f rtl/tmq_oe_sendq_query.sv rtl/tmq_oe_sendq_stream.sv build/mutants/eqy-120-source/tmq_oe_sendq.sv dv/mutants/proofs/tmq_oe_sendq_removal_view.sv
prep -top tmq_oe_sendq_removal_view

[match tmq_oe_sendq_removal_view]
gold-nomatch removal
gate-nomatch removal

[strategy sat]
use sat
depth 5
