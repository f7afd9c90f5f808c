[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 44

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D TMQ_FORMAL_DUT --ignore-assertions -G INSTRUMENTS=2 -G SETS=2 --top tmq_book_credit_formal_dut tmq_book_pkg.sv tmq_book_intake.sv tmq_book_publish.sv tmq_book_credit_formal.sv
read_slang -D SYNTHESIS -G INSTRUMENTS=2 -G SETS=2 --top tmq_book_credit_formal tmq_book_pkg.sv tmq_book_credit_formal.sv
prep -top tmq_book_credit_formal

[files]
../../rtl/tmq_book_pkg.sv
../../rtl/tmq_book_intake.sv
../../rtl/tmq_book_publish.sv
tmq_book_credit_formal.sv
