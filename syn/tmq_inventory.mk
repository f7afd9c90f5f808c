# Layout settings of the inventory unit

# Read the register files through copies whose supply rails stop 0.144 um inside the
# macro edges, because the platform's rails end 0.024 um from the signal pins and every
# routed pin in a rail's band is an M4 spacing fault (see trim_macro_rails.py).
TRIM_MACRO_RAILS = 1
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(WORK_HOME)/macros/$(name).lef)
