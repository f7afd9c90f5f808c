[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D TMQ_FORMAL_DUT --ignore-assertions -G INSTRUMENTS=2 -G LEVELS=4 --top tmq_book_levels_formal_dut tmq_book_pkg.sv tmq_ram_pkg.sv tmq_ram_1rw.sv tmq_book_levels_scan.sv tmq_book_levels_shift.sv tmq_book_levels.sv tmq_book_levels_formal.sv
read_slang -D SYNTHESIS -G INSTRUMENTS=2 -G LEVELS=4 --top tmq_book_levels_formal tmq_book_pkg.sv tmq_book_levels_formal.sv
prep -top tmq_book_levels_formal

[files]
../../rtl/tmq_book_pkg.sv
../../rtl/tmq_ram_pkg.sv
../../rtl/tmq_ram_1rw.sv
../../rtl/tmq_book_levels_scan.sv
../../rtl/tmq_book_levels_shift.sv
../../rtl/tmq_book_levels.sv
tmq_book_levels_formal.sv
