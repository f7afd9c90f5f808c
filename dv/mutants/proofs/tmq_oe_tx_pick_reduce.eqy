# Row 124 of the mutation table: the index wraps by the session count cut to one bit, which is 0
# Run from the repository root: eqy -f dv/mutants/proofs/tmq_oe_tx_pick_reduce.eqy -d build/mutants/eqy-124
# The stage and beat units are black boxes in both versions, because the change is in the
# segment choice of tmq_oe_tx alone. The proof holds at the built size of four sessions.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top tmq_oe_tx --blackboxed-module tmq_oe_tx_stage --blackboxed-module tmq_oe_tx_beats --blackboxed-module tmq_ram_1r1w rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f rtl/macros.f rtl/tmq_oe_tx_stage.sv rtl/tmq_oe_tx_beats.sv rtl/tmq_oe_tx.sv
prep -top tmq_oe_tx

[gate]
exec -expect-return 0 -- mkdir -p build/mutants/eqy-124-source
exec -expect-return 0 -- sed -e "s/^        index = index - (SESSION_W + 1)'(SESSIONS);$/        index = index - (SESSION_W - 1)'(SESSIONS);/" rtl/tmq_oe_tx.sv > build/mutants/eqy-124-source/tmq_oe_tx.sv
exec -expect-return 1 -- cmp -s rtl/tmq_oe_tx.sv build/mutants/eqy-124-source/tmq_oe_tx.sv
read_slang -D SYNTHESIS --ignore-assertions --top tmq_oe_tx --blackboxed-module tmq_oe_tx_stage --blackboxed-module tmq_oe_tx_beats --blackboxed-module tmq_ram_1r1w rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f rtl/macros.f rtl/tmq_oe_tx_stage.sv rtl/tmq_oe_tx_beats.sv build/mutants/eqy-124-source/tmq_oe_tx.sv
prep -top tmq_oe_tx

[strategy sat]
use sat
depth 5
