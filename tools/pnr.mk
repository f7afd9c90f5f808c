# Layout and equivalence command lines of the team's tools

LAYPNR ?= $(shell command -v laypnr)
EQCHECK := eqcheck
PNR_CORES ?= 4
EQUIV_BUDGET_S ?= 1800

# Folders of one unit, named by UNIT
PNR_DIR = $(abspath $(BUILD))/pnr/$(UNIT)
PNR_SYNTH_DIR = $(PNR_DIR)/synth
PNR_FLOW_DIR = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW_DIR)/results/asap7/$(UNIT)/base
PNR_EQUIV_DIR = $(PNR_DIR)/equiv

# Synthesis of one unit, with the stages and the reference for equivalence
UNIT_SYNTH_RUN = SYNTH_TOP=$(UNIT) SYNTH_RTL_F=$(UNIT_RTL_F) SYNTH_SDC=$(SDC_FILE) SYNTH_OUT=$(PNR_SYNTH_DIR) \
  SYNTH_UNITS= SYNTH_PARAMETERS="$(UNIT_PARAMETERS)" \
  SYNTH_STAGES=$(PNR_SYNTH_DIR)/stages SYNTH_REFERENCE=$(PNR_SYNTH_DIR)/reference.v \
  SYNTH_LIBS="$(WC_LIB_FILES) $(MACRO_LIB_FILES)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
  SYNTH_THREADS=$(PNR_CORES) $(GATESYN) --run-record $(PNR_SYNTH_DIR)/run.json tools/synth.tcl

# Stock flow on the router, from the netlist of synthesis; -o keeps the flow from
# synthesizing again over the copied netlist
UNIT_LAYOUT_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_FLOW_DIR) TMQ_UNIT=$(UNIT) TMQ_RTL_F=$(UNIT_RTL_F) \
  SYNTH_NETLIST_FILES=$(PNR_SYNTH_DIR)/$(UNIT).v OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
  RUN_RECORD=1 \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# Equivalence of the routed netlist against the RTL; the checker refuses inputs in its
# own folder and paths through links, so the inputs go one folder below a real path
EQUIV_LIBS = $(WC_LIB_FILES) $(MACRO_LIB_FILES)
UNIT_EQUIV_PREPARE = rm -rf $(PNR_EQUIV_DIR) && mkdir -p $(PNR_EQUIV_DIR)/in && \
  cp $(PNR_SYNTH_DIR)/reference.v $(PNR_SYNTH_DIR)/reference.v.boxes $(PNR_EQUIV_DIR)/in/ && \
  cp $(PNR_RESULTS)/6_final.v $(PNR_EQUIV_DIR)/in/routed.v && \
  cp -r $(PNR_SYNTH_DIR)/stages $(PNR_EQUIV_DIR)/in/stages && \
  sed -e 's|@TOP@|$(UNIT)|' -e 's|@BUDGET@|$(EQUIV_BUDGET_S)|' -e 's|@THREADS@|$(PNR_CORES)|' \
    -e "s|@LIBS@|$(subst $(space),$(comma) ,$(strip $(foreach lib,$(EQUIV_LIBS),'$(lib)')))|" \
    tools/equiv/job.yaml.in > $(PNR_EQUIV_DIR)/job.yaml
UNIT_EQUIV_RUN = (cd $$(realpath $(PNR_EQUIV_DIR)) && $(EQCHECK) --config job.yaml) && status=0 || status=$$?; \
  echo "exit $$status" > $(PNR_EQUIV_DIR)/verdict.txt

empty :=
space := $(empty) $(empty)
comma := ,
