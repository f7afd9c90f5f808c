# Row 76 of the mutation table: the last arm of the query word select gives ones
# Run from the repository root: eqy -f dv/mutants/proofs/tmq_risk_query_select.eqy -d build/mutants/eqy-76
# The read path is left unmatched, so that the range check of the read data and the query word
# select are proved together in the partition of rdata_q.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top tmq_risk_config rtl/tmq_risk_pkg.sv rtl/tmq_risk_config.sv
prep -top tmq_risk_config

[gate]
exec -expect-return 0 -- mkdir -p build/mutants/eqy-76-source
exec -expect-return 0 -- sed -e "s/^      default: query_value = '0;$/      default: query_value = '1;/" rtl/tmq_risk_config.sv > build/mutants/eqy-76-source/tmq_risk_config.sv
exec -expect-return 1 -- cmp -s rtl/tmq_risk_config.sv build/mutants/eqy-76-source/tmq_risk_config.sv
read_slang -D SYNTHESIS --ignore-assertions --top tmq_risk_config rtl/tmq_risk_pkg.sv build/mutants/eqy-76-source/tmq_risk_config.sv
prep -top tmq_risk_config

[match tmq_risk_config]
gold-nomatch query_offset
gate-nomatch query_offset
gold-nomatch query_side
gate-nomatch query_side
gold-nomatch query_word
gate-nomatch query_word
gold-nomatch query_side_state
gate-nomatch query_side_state
gold-nomatch query_value
gate-nomatch query_value
gold-nomatch read_data
gate-nomatch read_data

[strategy sat]
use sat
depth 5
