# Layout settings of the ingress unit

# Give the 64 register-file macros of the book store wide channels. With a 2 um halo
# at 40% utilization the router left 8,752 spacing and short faults at their pins.
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 25
