// Lint waivers

`verilator_config

// Book levels are numbered from level 1 at index 0, as the port record lists them
lint_off -rule ASCRANGE -file "*rtl/tmq_pkg.sv"
lint_off -rule ASCRANGE -file "*rtl/tmq_book_pkg.sv"

// The builder's records name their fields after the feed (reference, delete), which only
// clash with C++ words, and Verilator renames them in its generated code
lint_off -rule SYMRSVDWORD -file "*rtl/tmq_book_*.sv" -match "*'reference'*"
lint_off -rule SYMRSVDWORD -file "*rtl/tmq_book_pkg.sv" -match "*'delete'*"

// The gate's limit record names the reference price as the specification does, which only
// clashes with a C++ word in Verilator's generated code
lint_off -rule SYMRSVDWORD -file "*rtl/tmq_risk_*.sv" -match "*'reference'*"

// The last synchronizer flop drives the engine's asynchronous resets, and the first feeds it as data
lint_off -rule SYNCASYNCNET -file "*rtl/tmq_reset_sync.sv"

// Every build reads the package whole, and a build with one unit leaves most constants unread
lint_off -rule UNUSEDPARAM -file "*rtl/tmq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/tmq_book_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/tmq_risk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/tmq_oe_pkg.sv"

// The builder's register slave ignores protection and strobes, since every write is a full word
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmq_book_config.sv" -match "*'s_axi_*prot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmq_book_config.sv" -match "*'s_axi_wstrb'*"

// The small testbench build has 40 instruments, so the gate's state rows are addressed by
// the low six bits of an instrument number
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmq_risk_state.sv" -match "*'commit_instrument'?9:6?"

// The gate's reference model class is kept in its package, as the builder's model is
lint_off -rule DECLFILENAME -file "*dv/risk/model/tmq_risk_model_pkg.sv" -match "*CLASS name: 'tmq_risk_model'"

// The builder's tests read the AXI master's last read cycle, and the gate's tests do not
lint_off -rule UNUSEDSIGNAL -file "*dv/common/tmq_axi_lite_master.sv" -match "*'last_read_cycle'"

// The session bench's tasks take whole integers for sessions, lengths and counts, of which the
// two-session build reads only the low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tmq_oe_session_tb.sv" -match "*function variable*"

// Testbench monitors keep their own bookkeeping with blocking assignments at the clock edge,
// and no design logic reads those variables
lint_off -rule BLKSEQ -file "*dv/*"

// Testbench variables start from their declared values and are then written by the testbench alone
lint_off -rule PROCASSINIT -file "*dv/*"

// The design is inlined into the testbench top, whose task step then seems to be hidden by
// an argument of the same name, although the two scopes never meet
lint_off -rule VARHIDDEN -file "*rtl/tmq_decision_tokens.sv" -match "*'step'*"

// The exchange model keeps its classes in its package, and its self-test keeps its
// behavioural TCP client inside the bench
lint_off -rule DECLFILENAME -file "*dv/oe/exchange/tmq_oe_exchange_pkg.sv" -match "*CLASS name: 'tmq_oe_*'"
lint_off -rule DECLFILENAME -file "*dv/oe/exchange/tmq_oe_exchange_selftest.sv" -match "*CLASS name: 'tmq_oe_client'"

// The decoder's record of a protocol error (type and length) has no register yet: software
// sees the error as the session's last error and the PROTOCOL_ERRORS counter
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmq_oe_top.sv" -match "*'decode_error'*"

// The orders unit testbench keeps its reference model in int arithmetic and compares it with
// the narrower record fields, and its helpers take whole ints for slots, sessions and counts
lint_off -rule WIDTHEXPAND -file "*dv/unit/tmq_oe_orders_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/tmq_oe_orders_tb.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tmq_oe_orders_tb.sv"

// Coverage exclusions

// A stage command's derivation runs at least four divisions, far longer than the 24-cycle
// guard of the commit before it, so a derivation never ends inside the guard at the full size
coverage_off -file "*rtl/tmq_config.sv" -lines 450-454

// The stage state is reset and only ever loaded with one of its five states
coverage_off -file "*rtl/tmq_config.sv" -lines 461-463

// The four derivation states fill the two-bit state register, so the default arm is never taken
coverage_off -file "*rtl/tmq_config_derive.sv" -lines 308-310

// The idle tick comes once every 2^46 cycles at the full time width. The unit testbench of
// the token buckets runs a 16-bit time, whose long idle periods take this path.
coverage_off -file "*rtl/tmq_decision_tokens.sv" -lines 277-279
coverage_off -file "*rtl/tmq_decision_tokens.sv" -lines 294

// The order-entry testbench builds the block with four sessions, as many as the register map
// holds, so every session address names a configured session and every session's interrupt
// cause is in use
coverage_off -file "*rtl/tmq_oe_config.sv" -lines 341-342
coverage_off -file "*rtl/tmq_oe_config.sv" -lines 514
coverage_off -file "*rtl/tmq_oe_config.sv" -lines 659-660

// The decoder hands the orders unit only the five answer types, each of which has its own arm
coverage_off -file "*rtl/tmq_oe_orders_pipe.sv" -lines 417-418

// The staging state is reset and only ever loaded with one of its seven states
coverage_off -file "*rtl/tmq_oe_tx_stage.sv" -lines 210
