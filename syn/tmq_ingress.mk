# Layout settings of the ingress unit

# Give the 64 register-file macros of the book store wide channels. With a 2 um halo
# at 40% utilization the router left 8,752 spacing and short faults at their pins.
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 25

# Read the register files through copies whose supply rails stop 0.144 um inside the
# macro edges, as for the inventory unit. On the platform's own abstracts the wide
# channels above still left 5,075 faults on M4 against the rails (see trim_macro_rails.py).
TRIM_MACRO_RAILS = 1
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(WORK_HOME)/macros/$(name).lef)
