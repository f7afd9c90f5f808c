# Layout settings of the inventory unit

# Read the register files through copies whose supply rails stop 0.144 um inside the
# macro edges. The platform's rails reach into the unobstructed M4 strip at the pin edge,
# 0.024 um from the signal pins (see trim_macro_rails.py).
TRIM_MACRO_RAILS = 1
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(WORK_HOME)/macros/$(name).lef)
