// Order-book builder RTL in compile order
rtl/tmq_book_pkg.sv
rtl/tmq_ram_pkg.sv
rtl/tmq_ram_1rw.sv
rtl/tmq_ram_1r1w.sv
rtl/tmq_reset_sync.sv
rtl/tmq_book_intake.sv
rtl/tmq_book_orders.sv
rtl/tmq_book_levels_scan.sv
rtl/tmq_book_levels_shift.sv
rtl/tmq_book_levels.sv
rtl/tmq_book_publish.sv
rtl/tmq_book_config.sv
rtl/tmq_book_top.sv
