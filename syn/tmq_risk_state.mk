# Layout settings of the gate's state unit

# Read the 40 register files of the state RAM through copies whose supply rails stop
# 0.144 um inside the macro edges, as for the engine's inventory and ingress units
# (see trim_macro_rails.py).
TRIM_MACRO_RAILS = 1
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(WORK_HOME)/macros/$(name).lef)
