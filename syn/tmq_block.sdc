# Tamarack-MMQG constraints of a block top, read after tmq.sdc

# Leave the block's own reset input untimed. It is asynchronous, and the reset
# synchronizer behind it retimes its release for every unit.
set_false_path -from [get_ports rst_ni]
