[tasks]
prove
prove_wide
cover

[options]
prove: mode prove
prove: depth 10
prove_wide: mode prove
prove_wide: depth 10
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -G PB=4 --top tmq_constraint_formal tmq_pkg.sv tmq_constraint.sv tmq_constraint_formal.sv
prove_wide: read_slang -D SYNTHESIS -G PB=6 --top tmq_constraint_formal tmq_pkg.sv tmq_constraint.sv tmq_constraint_formal.sv
cover: read_slang -D SYNTHESIS -G PB=4 --top tmq_constraint_formal tmq_pkg.sv tmq_constraint.sv tmq_constraint_formal.sv
prep -top tmq_constraint_formal

[files]
../../rtl/tmq_pkg.sv
../../rtl/tmq_constraint.sv
tmq_constraint_formal.sv
