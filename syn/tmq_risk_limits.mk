# Layout settings of the gate's limits unit

# Read the 32 register files of the limit RAM through copies whose supply rails stop
# 0.144 um inside the macro edges. On the platform's own abstracts the router left 5,341
# faults, most of them on M4 between the macro pins and the rails (see trim_macro_rails.py).
TRIM_MACRO_RAILS = 1
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(WORK_HOME)/macros/$(name).lef)
