# Reduced size for layout

# The order table holds 144,000 cells at full size, most of them in the 16,384 epoch
# flops of 1,024 instruments and their reads, so it is laid out at 64 instruments and
# 256 sets. The value must name every field of cfg_t, and the others keep their
# full-size values.
UNIT_PARAMETERS = CFG=tmq_book_pkg::cfg_t'{instruments:64,sets:256,ways:4,stash:16,levels:16}
