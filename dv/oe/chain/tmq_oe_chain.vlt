`verilator_config

// The engine's AXI master stamps each read for the engine's own tests, which this bench does not use
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tmq_axi_master.sv" -match "*last_read_cycle*"
