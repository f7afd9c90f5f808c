[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D TMQ_FORMAL_DUT --ignore-assertions -G INSTRUMENTS=2 -G SETS=2 -G WAYS=2 -G STASH=2 --top tmq_book_orders_formal_dut tmq_book_pkg.sv tmq_ram_pkg.sv tmq_ram_1rw.sv tmq_book_orders.sv tmq_book_orders_formal.sv
read_slang -D SYNTHESIS -G INSTRUMENTS=2 -G SETS=2 -G WAYS=2 -G STASH=2 -G REFERENCES=8 --top tmq_book_orders_formal tmq_book_pkg.sv tmq_book_orders_formal.sv
prep -top tmq_book_orders_formal

[files]
../../rtl/tmq_book_pkg.sv
../../rtl/tmq_ram_pkg.sv
../../rtl/tmq_ram_1rw.sv
../../rtl/tmq_book_orders.sv
tmq_book_orders_formal.sv
