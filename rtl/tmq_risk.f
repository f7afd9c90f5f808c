// Pre-trade risk gate RTL in compile order
rtl/tmq_risk_pkg.sv
rtl/tmq_ram_pkg.sv
rtl/tmq_ram_1r1w.sv
rtl/tmq_reset_sync.sv
rtl/tmq_risk_intake.sv
rtl/tmq_risk_limits.sv
rtl/tmq_risk_state_pkg.sv
rtl/tmq_risk_state_commit.sv
rtl/tmq_risk_state_release.sv
rtl/tmq_risk_state_bucket.sv
rtl/tmq_risk_state.sv
rtl/tmq_risk_output_fifo.sv
rtl/tmq_risk_output.sv
rtl/tmq_risk_config.sv
rtl/tmq_risk_top.sv
