[tasks]
prove : small default
cover : small default
prove_wide : wide

[options]
~cover: mode prove
prove: depth 6
prove_wide: depth 6
cover: mode cover
cover: depth 13

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
small: read_slang -D SYNTHESIS -D TMQ_FORMAL_DUT --ignore-assertions -G INSTRUMENTS=2 -G TIME_BITS=8 -G REPLAY_EPOCH=4 --top tmq_decision_formal_dut -f rtl.f tmq_decision_formal.sv
wide: read_slang -D SYNTHESIS -D TMQ_FORMAL_DUT --ignore-assertions -G INSTRUMENTS=4 -G TIME_BITS=8 -G REPLAY_EPOCH=4 --top tmq_decision_formal_dut -f rtl.f tmq_decision_formal.sv
# Make token availability a free input, because the buckets only ever withhold a request
cutpoint tmq_decision_formal_dut/w:u_decision.token_available
small: read_slang -D SYNTHESIS -G INSTRUMENTS=2 -G PB=4 -G TIME_BITS=8 -G REPLAY_EPOCH=4 --top tmq_decision_formal tmq_pkg.sv tmq_decision_pkg.sv tmq_decision_formal.sv
wide: read_slang -D SYNTHESIS -G INSTRUMENTS=4 -G PB=4 -G TIME_BITS=8 -G REPLAY_EPOCH=4 --top tmq_decision_formal tmq_pkg.sv tmq_decision_pkg.sv tmq_decision_formal.sv
prep -top tmq_decision_formal

[files]
../../rtl/tmq_pkg.sv
../../rtl/tmq_decision_pkg.sv
../../rtl/tmq_ram_pkg.sv
../../rtl/tmq_ram_1r1w.sv
../../rtl/tmq_ram_1rw.sv
../../rtl/tmq_decision_quotes.sv
../../rtl/tmq_decision_sides.sv
../../rtl/tmq_decision_output.sv
../../rtl/tmq_decision_resolve.sv
../../rtl/tmq_decision_scanner.sv
../../rtl/tmq_decision_replay.sv
../../rtl/tmq_decision_tokens.sv
../../rtl/tmq_decision.sv
tmq_decision_formal.sv

[file rtl.f]
tmq_pkg.sv
tmq_decision_pkg.sv
tmq_ram_pkg.sv
tmq_ram_1r1w.sv
tmq_ram_1rw.sv
tmq_decision_quotes.sv
tmq_decision_sides.sv
tmq_decision_output.sv
tmq_decision_resolve.sv
tmq_decision_scanner.sv
tmq_decision_replay.sv
tmq_decision_tokens.sv
tmq_decision.sv
