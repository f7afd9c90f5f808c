# Row 104 of the mutation table: CONNECT leaves the delayed-ACK timer's stop low
# Run from the repository root: eqy -f dv/mutants/proofs/tmq_oe_delayed_stop.eqy -d build/mutants/eqy-104
# The stop signal and the timer's stop input differ by design, so they are left unmatched and
# the proof lands on the timer's state. The next state is left unmatched too, because the proof
# needs to see that CONNECT sets it to SYN_SENT, where the timer stops in both versions.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top tmq_oe_session_tcp rtl/tmq_oe_pkg.sv rtl/tmq_oe_session_timer.sv rtl/tmq_oe_session_limits.sv rtl/tmq_oe_session_receive.sv rtl/tmq_oe_session_tcp.sv
prep -top tmq_oe_session_tcp

[gate]
exec -expect-return 0 -- mkdir -p build/mutants/eqy-104-source
exec -expect-return 0 -- sed -e "s/^      delayed_stop      = 1'b1;$/      delayed_stop      = 1'b0;/" rtl/tmq_oe_session_tcp.sv > build/mutants/eqy-104-source/tmq_oe_session_tcp.sv
exec -expect-return 1 -- cmp -s rtl/tmq_oe_session_tcp.sv build/mutants/eqy-104-source/tmq_oe_session_tcp.sv
read_slang -D SYNTHESIS --ignore-assertions --top tmq_oe_session_tcp rtl/tmq_oe_pkg.sv rtl/tmq_oe_session_timer.sv rtl/tmq_oe_session_limits.sv rtl/tmq_oe_session_receive.sv build/mutants/eqy-104-source/tmq_oe_session_tcp.sv
prep -top tmq_oe_session_tcp

[match tmq_oe_session_tcp]
gold-nomatch delayed_stop
gate-nomatch delayed_stop
gold-nomatch u_delayed_timer.stop_i
gate-nomatch u_delayed_timer.stop_i
gold-nomatch state_d
gate-nomatch state_d

[strategy sat]
use sat
depth 5
