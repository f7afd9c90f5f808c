# Row 46 of the mutation table: the last arm of the counter select gives ones
# Run from the repository root: eqy -f dv/mutants/proofs/tmq_book_counter_select.eqy -d build/mutants/eqy-46
# The read path is left unmatched, so that the range check of the read data and the counter
# select are proved together in the partition of rdata_q.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top tmq_book_config rtl/tmq_book_pkg.sv rtl/tmq_book_config.sv
prep -top tmq_book_config

[gate]
exec -expect-return 0 -- mkdir -p build/mutants/eqy-46-source
exec -expect-return 0 -- sed -e "s/^      counter_value = '0;$/      counter_value = '1;/" rtl/tmq_book_config.sv > build/mutants/eqy-46-source/tmq_book_config.sv
exec -expect-return 1 -- cmp -s rtl/tmq_book_config.sv build/mutants/eqy-46-source/tmq_book_config.sv
read_slang -D SYNTHESIS --ignore-assertions --top tmq_book_config rtl/tmq_book_pkg.sv build/mutants/eqy-46-source/tmq_book_config.sv
prep -top tmq_book_config

[match tmq_book_config]
gold-nomatch counter_index
gate-nomatch counter_index
gold-nomatch counter_value
gate-nomatch counter_value
gold-nomatch read_data
gate-nomatch read_data

[strategy sat]
use sat
depth 5
