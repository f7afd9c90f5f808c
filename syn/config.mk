# Tamarack-MMQG on the ASAP7 platform of the stock flow

# Top of the layout, the whole engine or one unit
TMQ_UNIT ?= tmq_top

export DESIGN_NAME = $(TMQ_UNIT)
export DESIGN_NICKNAME = $(TMQ_UNIT)
export PLATFORM = asap7

TMQ_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# File list of the block that holds the top: the engine, the order-book builder or
# the risk gate. Expand the lists once, because every step of the flow evaluates each
# exported variable again, and the shell calls then cost about half a minute a step.
TMQ_RTL_F ?= $(if $(filter tmq_book_%,$(TMQ_UNIT)),rtl/tmq_book.f,$(if $(filter tmq_risk_%,$(TMQ_UNIT)),rtl/tmq_risk.f,rtl/tmq.f))
export VERILOG_FILES := $(addprefix $(TMQ_HOME)/,$(shell grep -v '^//' $(TMQ_HOME)/$(TMQ_RTL_F)))
export SDC_FILE = $(TMQ_HOME)/syn/tmq.sdc
export SYNTH_HDL_FRONTEND = slang

# Macros that the RAM wrappers instantiate
MACRO_NAMES := $(basename $(notdir $(shell grep -v '^//' $(TMQ_HOME)/rtl/macros.f)))
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners, timed at the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Report the slack of each corner and the unrouted nets after the final step
export POST_FINAL_REPORT_TCL = $(TMQ_HOME)/syn/report_corners.tcl

# Settings of one unit, where it has any
-include $(TMQ_HOME)/syn/$(TMQ_UNIT).mk
