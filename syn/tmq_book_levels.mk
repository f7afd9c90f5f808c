# Reduced size for layout

# Lay out the level book at 64 instruments, which cuts its RAM from 44 macros to 11.
# Keep the full 16 levels a side, because they set the compare and shift logic that
# the layout must time. The value must name every field of cfg_t.
UNIT_PARAMETERS = CFG=tmq_book_pkg::cfg_t'{instruments:64,sets:4096,ways:4,stash:16,levels:16}
