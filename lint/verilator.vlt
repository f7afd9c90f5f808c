// Lint waivers

`verilator_config

// Book levels are numbered from level 1 at index 0, as the port record lists them
lint_off -rule ASCRANGE -file "*rtl/tmq_pkg.sv"

// The last synchronizer flop drives the engine's asynchronous resets, and the first feeds it as data
lint_off -rule SYNCASYNCNET -file "*rtl/tmq_reset_sync.sv"

// Every build reads the package whole, and a build with one unit leaves most constants unread
lint_off -rule UNUSEDPARAM -file "*rtl/tmq_pkg.sv"

// Testbench monitors keep their own bookkeeping with blocking assignments at the clock edge,
// and no design logic reads those variables
lint_off -rule BLKSEQ -file "*dv/*"

// Testbench variables start from their declared values and are then written by the testbench alone
lint_off -rule PROCASSINIT -file "*dv/*"

// The design is inlined into the testbench top, whose task step then seems to be hidden by
// an argument of the same name, although the two scopes never meet
lint_off -rule VARHIDDEN -file "*rtl/tmq_decision_tokens.sv" -match "*'step'*"
