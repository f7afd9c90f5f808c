// Tamarack-MMQG RTL in compile order
rtl/tmq_pkg.sv
rtl/tmq_recip_coeff_pkg.sv
rtl/tmq_decision_pkg.sv
rtl/tmq_ram_pkg.sv
rtl/tmq_ram_1r1w.sv
rtl/tmq_ram_1rw.sv
rtl/tmq_reset_sync.sv
rtl/tmq_lzc.sv
rtl/tmq_ingress_replay.sv
rtl/tmq_ingress.sv
rtl/tmq_recip.sv
rtl/tmq_fairvalue.sv
rtl/tmq_inventory_fill.sv
rtl/tmq_inventory.sv
rtl/tmq_constraint.sv
rtl/tmq_decision_quotes.sv
rtl/tmq_decision_sides.sv
rtl/tmq_decision_output.sv
rtl/tmq_decision_resolve.sv
rtl/tmq_decision_scanner.sv
rtl/tmq_decision_replay.sv
rtl/tmq_decision_tokens.sv
rtl/tmq_decision.sv
rtl/tmq_config_divider.sv
rtl/tmq_config_derive.sv
rtl/tmq_config_store.sv
rtl/tmq_config_axi.sv
rtl/tmq_config_counters.sv
rtl/tmq_config_position.sv
rtl/tmq_config.sv
rtl/tmq_top.sv
