# Reduced size for layout

# The unit passes 40,000 cells at 1,024 instruments, so it is laid out at 64. The
# value must name every field of cfg_t, and the others keep their full-size values.
UNIT_PARAMETERS = CFG=tmq_pkg::cfg_t'{instruments:64,fill_window:20,price_bits:32,time_bits:48,replay_epoch:256}
