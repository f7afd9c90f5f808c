# Team tool command lines

# Simulator
SIM := poppy sim

# One simulation thread and one build thread a run, because the test lists already run one
# simulator a core. With its default of a thread a core, an engine test took five times the
# CPU time and no less wall time.
SIM_THREADS ?= 1
SIM_RUN = $(SIM) --cache $(BUILD)/sim-cache --timescale 1ns/1ps --threads $(SIM_THREADS) \
  --build-threads $(SIM_THREADS)

# Top-level testbench runs, words {test} and {seed} filled per run
export TMQ_SIM = $(SIM_RUN) --top $(TB_TOP) -f $(RTL_F) -f $(MACROS_F) -f $(TB_F)
export TMQ_SIM_ARGS = --seed {seed}
export TMQ_SIM_RANDOM_ARGS = --two-state=random:{seed} --two-state-module $(TOP)

# Builder top-level testbench runs, passed to the runner by the Makefile
BOOK_SIM = $(SIM_RUN) --top $(BOOK_TB_TOP) -f $(BOOK_RTL_F) -f $(MACROS_F) -f $(BOOK_TB_F)
BOOK_SIM_RANDOM_ARGS = --two-state=random:{seed} --two-state-module $(BOOK_TOP)
BOOK_SIM_SMALL_ARGS = -D TMQ_BOOK_SMALL

# Gate top-level testbench runs, passed to the runner by the Makefile
RISK_SIM = $(SIM_RUN) --top $(RISK_TB_TOP) -f $(RISK_RTL_F) -f $(MACROS_F) -f $(RISK_TB_F)
RISK_SIM_RANDOM_ARGS = --two-state=random:{seed} --two-state-module $(RISK_TOP)
RISK_SIM_SMALL_ARGS = -D TMQ_RISK_SMALL

# Order-entry top-level testbench runs, passed to the runner by the Makefile
# The proof properties' checker binds itself into the order-entry top in these runs only
OE_SIM = $(SIM_RUN) --top $(OE_TB_TOP) -f $(OE_RTL_F) -f $(MACROS_F) -f $(OE_TB_F) $(OE_FORMAL_PROPS)
OE_SIM_RANDOM_ARGS = --two-state=random:{seed} --two-state-module $(OE_TOP)

# Gate-level run of the synthesized netlist with the platform's cell models, timing off,
# from unknown values; only the packages of the RTL list are compiled beside the netlist
CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
RTL_PACKAGES = $(filter %_pkg.sv,$(shell grep -v '^//' $(RTL_F)))
GL_RUN = $(SIM) --cache $(BUILD)/gl/sim-cache --timescale 1ns/1ps -nospecify -D TMQ_GATE_LEVEL --top $(TB_TOP) \
  $(RTL_PACKAGES) $(GL_NETLIST) $(addprefix -v ,$(CELL_MODELS)) -f $(MACROS_F) -f $(TB_F) $(GL_CHECK) \
  --seed 1 +TEST=$(GL_TEST) +SEED=1

# The same for the builder, with the builder's packages and its own cache
BOOK_RTL_PACKAGES = $(filter %_pkg.sv,$(shell grep -v '^//' $(BOOK_RTL_F)))
BOOK_GL_RUN = $(SIM) --cache $(BUILD)/gl-book/sim-cache --timescale 1ns/1ps -nospecify -D TMQ_GATE_LEVEL \
  --top $(BOOK_TB_TOP) $(BOOK_RTL_PACKAGES) $(BOOK_GL_NETLIST) $(addprefix -v ,$(CELL_MODELS)) -f $(MACROS_F) \
  -f $(BOOK_TB_F) $(BOOK_GL_CHECK) --seed 1 +TEST=$(BOOK_GL_TEST) +SEED=1

# The same for the gate
RISK_RTL_PACKAGES = $(filter %_pkg.sv,$(shell grep -v '^//' $(RISK_RTL_F)))
RISK_GL_RUN = $(SIM) --cache $(BUILD)/gl-risk/sim-cache --timescale 1ns/1ps -nospecify -D TMQ_GATE_LEVEL \
  --top $(RISK_TB_TOP) $(RISK_RTL_PACKAGES) $(RISK_GL_NETLIST) $(addprefix -v ,$(CELL_MODELS)) -f $(MACROS_F) \
  -f $(RISK_TB_F) $(RISK_GL_CHECK) --seed 1 +TEST=$(RISK_GL_TEST) +SEED=1

# Synthesis
GATESYN := gatesyn
THREADS ?= $(shell nproc)
MACRO_MODELS = $(shell grep -v '^//' $(MACROS_F))

ELAB_RUN = $(GATESYN) --run-record $(BUILD)/elab/run.json lint --top $(TOP) \
  --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) -f $(RTL_F)

ELAB_BOOK_RUN = $(GATESYN) --run-record $(BUILD)/elab-book/run.json lint --top $(BOOK_TOP) \
  --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) -f $(BOOK_RTL_F)

ELAB_RISK_RUN = $(GATESYN) --run-record $(BUILD)/elab-risk/run.json lint --top $(RISK_TOP) \
  --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) -f $(RISK_RTL_F)

SYNTH_TOP_UNITS := u_reset_sync u_ingress u_recip u_fairvalue u_inventory u_constraint u_decision u_config
SYNTH_RUN = SYNTH_TOP=$(TOP) SYNTH_RTL_F=$(RTL_F) SYNTH_SDC="$(SDC_FILE) $(BLOCK_SDC_FILE)" SYNTH_OUT=$(BUILD)/synth \
  SYNTH_UNITS="$(SYNTH_TOP_UNITS)" \
  SYNTH_LIBS="$(WC_LIB_FILES) $(MACRO_LIB_FILES)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
  SYNTH_THREADS=$(THREADS) $(GATESYN) --run-record $(BUILD)/synth/run.json tools/synth.tcl

BOOK_SYNTH_UNITS := u_reset_sync u_intake u_orders u_levels u_publish u_config
BOOK_SYNTH_RUN = SYNTH_TOP=$(BOOK_TOP) SYNTH_RTL_F=$(BOOK_RTL_F) SYNTH_SDC="$(SDC_FILE) $(BLOCK_SDC_FILE)" SYNTH_OUT=$(BUILD)/synth-book \
  SYNTH_UNITS="$(BOOK_SYNTH_UNITS)" \
  SYNTH_LIBS="$(WC_LIB_FILES) $(MACRO_LIB_FILES)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
  SYNTH_THREADS=$(THREADS) $(GATESYN) --run-record $(BUILD)/synth-book/run.json tools/synth.tcl

ELAB_OE_RUN = $(GATESYN) --run-record $(BUILD)/elab-oe/run.json lint --top $(OE_TOP) \
  --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) -f $(OE_RTL_F)

RISK_SYNTH_UNITS := u_reset_sync u_intake u_limits u_state u_output u_config
RISK_SYNTH_RUN = SYNTH_TOP=$(RISK_TOP) SYNTH_RTL_F=$(RISK_RTL_F) SYNTH_SDC="$(SDC_FILE) $(BLOCK_SDC_FILE)" SYNTH_OUT=$(BUILD)/synth-risk \
  SYNTH_UNITS="$(RISK_SYNTH_UNITS)" \
  SYNTH_LIBS="$(WC_LIB_FILES) $(MACRO_LIB_FILES)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
  SYNTH_THREADS=$(THREADS) $(GATESYN) --run-record $(BUILD)/synth-risk/run.json tools/synth.tcl

OE_SYNTH_UNITS := u_reset_sync u_orders u_sendq u_tx u_buffers u_rx u_decode u_session u_config
OE_SYNTH_RUN = SYNTH_TOP=$(OE_TOP) SYNTH_RTL_F=$(OE_RTL_F) SYNTH_SDC="$(SDC_FILE) $(BLOCK_SDC_FILE)" SYNTH_OUT=$(BUILD)/synth-oe \
  SYNTH_UNITS="$(OE_SYNTH_UNITS)" \
  SYNTH_LIBS="$(WC_LIB_FILES) $(MACRO_LIB_FILES)" SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
  SYNTH_THREADS=$(THREADS) $(GATESYN) --run-record $(BUILD)/synth-oe/run.json tools/synth.tcl

# Check that the team's tools are on PATH, since no package installs them
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "tools-check: $$tool not found"; exit 1; }; \
	done
	@echo "tools-check: team tools found"
