# Tamarack-MMQG build

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
PYTHON ?= python3

RTL_F := rtl/tmq.f
MACROS_F := rtl/macros.f
TB_F := dv/tb.f
TOP := tmq_top
TB_TOP := tmq_tb
RECIP_TB_TOP := tmq_recip_tb
RECIP_SOURCES := rtl/tmq_pkg.sv rtl/tmq_recip_coeff_pkg.sv rtl/tmq_recip.sv dv/unit/tmq_recip_tb.sv
TOKENS_TB_TOP := tmq_decision_tokens_tb
TOKENS_SOURCES := rtl/tmq_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f $(MACROS_F) \
  rtl/tmq_decision_tokens.sv dv/unit/tmq_decision_tokens_tb.sv
REPLAY_TB_TOP := tmq_decision_replay_tb
REPLAY_SOURCES := rtl/tmq_pkg.sv rtl/tmq_decision_replay.sv dv/unit/tmq_decision_replay_tb.sv
RISK_FIFO_TB_TOP := tmq_risk_output_fifo_tb
RISK_FIFO_SOURCES := rtl/tmq_risk_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f $(MACROS_F) \
  rtl/tmq_risk_output_fifo.sv dv/unit/tmq_risk_output_fifo_tb.sv

# Order-book builder
BOOK_RTL_F := rtl/tmq_book.f
BOOK_TB_F := dv/book/tb.f
BOOK_TOP := tmq_book_top
BOOK_TB_TOP := tmq_book_tb
BOOK_ONLY_SOURCES = $(filter-out $(shell grep -v '^//' $(RTL_F)),$(shell grep -v '^//' $(BOOK_RTL_F)))
LEVELS_TB_TOP := tmq_book_levels_tb
BOOK_MODEL := dv/book/model/tmq_book_model_pkg.sv
LEVELS_SOURCES := -f $(BOOK_RTL_F) -f $(MACROS_F) $(BOOK_MODEL) dv/unit/tmq_book_levels_tb.sv
CHAIN_TB_TOP := tmq_book_chain_tb
CHAIN_SOURCES = -f $(RTL_F) $(BOOK_ONLY_SOURCES) -f $(MACROS_F) dv/model/tmq_model_pkg.sv $(BOOK_MODEL) \
  dv/tb/tmq_tb_pkg.sv dv/tb/tmq_order_entry.sv dv/tb/tmq_axi_master.sv dv/book/chain/tmq_book_chain_tb.sv

# Pre-trade risk gate
RISK_RTL_F := rtl/tmq_risk.f
RISK_TB_F := dv/risk/tb.f
RISK_TOP := tmq_risk_top
RISK_TB_TOP := tmq_risk_tb
RISK_ONLY_SOURCES = $(filter-out $(shell grep -v '^//' $(RTL_F)),$(shell grep -v '^//' $(RISK_RTL_F)))
RISK_CHAIN_TB_TOP := tmq_risk_chain_tb
RISK_CHAIN_SOURCES = -f $(RTL_F) $(RISK_ONLY_SOURCES) -f $(MACROS_F) dv/model/tmq_model_pkg.sv dv/tb/tmq_tb_pkg.sv \
  dv/tb/tmq_book_source.sv dv/tb/tmq_order_entry.sv dv/tb/tmq_fill_source.sv dv/tb/tmq_axi_master.sv \
  dv/risk/tb/tmq_risk_props.sv dv/risk/chain/tmq_risk_chain_tb.sv

# Order-entry engine
OE_RTL_F := rtl/tmq_oe.f
OE_TB_F := dv/oe/tb.f
OE_FORMAL_PROPS := dv/oe/tb/tmq_oe_formal_props.sv
OE_TOP := tmq_oe_top
OE_TB_TOP := tmq_oe_tb
OE_CONFIG := tmq_oe_config
OE_CONFIG_TB_TOP := tmq_oe_config_tb
OE_CONFIG_SOURCES := rtl/tmq_oe_pkg.sv rtl/tmq_oe_config_counters.sv rtl/tmq_oe_config.sv \
  dv/unit/tmq_oe_config_tb.sv
OE_DECODE := tmq_oe_decode
OE_BUFFERS := tmq_oe_buffers
OE_DECODE_TB_TOP := tmq_oe_decode_tb
OE_DECODE_SOURCES := rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f $(MACROS_F) \
  rtl/tmq_oe_buffers.sv rtl/tmq_oe_decode_fifo.sv rtl/tmq_oe_decode.sv dv/unit/tmq_oe_decode_tb.sv
OE_EXCHANGE_TB_TOP := tmq_oe_exchange_selftest
OE_EXCHANGE_SOURCES := dv/oe/exchange/tmq_oe_exchange_pkg.sv dv/oe/exchange/tmq_oe_exchange_selftest.sv
OE_SENDQ := tmq_oe_sendq
OE_SENDQ_TB_TOP := tmq_oe_sendq_tb
OE_SENDQ_SOURCES := rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f $(MACROS_F) \
  rtl/tmq_oe_sendq_query.sv rtl/tmq_oe_sendq_stream.sv rtl/tmq_oe_sendq.sv dv/unit/tmq_oe_sendq_tb.sv
OE_TX := tmq_oe_tx
OE_TX_TB_TOP := tmq_oe_tx_tb
OE_TX_SOURCES := rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f $(MACROS_F) \
  rtl/tmq_oe_tx_stage.sv rtl/tmq_oe_tx_beats.sv rtl/tmq_oe_tx.sv dv/unit/tmq_oe_tx_tb.sv
OE_SESSION := tmq_oe_session
OE_SESSION_TB_TOP := tmq_oe_session_tb
OE_SESSION_SOURCES := rtl/tmq_oe_pkg.sv rtl/tmq_oe_session_timer.sv rtl/tmq_oe_session_limits.sv \
  rtl/tmq_oe_session_receive.sv rtl/tmq_oe_session_tcp.sv rtl/tmq_oe_session.sv dv/unit/tmq_oe_session_tb.sv
OE_RX := tmq_oe_rx
OE_RX_TB_TOP := tmq_oe_rx_tb
OE_RX_SOURCES := rtl/tmq_oe_pkg.sv rtl/tmq_oe_rx_options.sv rtl/tmq_oe_rx_assemble.sv rtl/tmq_oe_rx.sv dv/unit/tmq_oe_rx_tb.sv
OE_ORDERS := tmq_oe_orders
OE_ORDERS_TB_TOP := tmq_oe_orders_tb
OE_ORDERS_SOURCES := rtl/tmq_oe_pkg.sv rtl/tmq_ram_pkg.sv rtl/tmq_ram_1r1w.sv -f $(MACROS_F) \
  rtl/tmq_oe_orders_reports.sv rtl/tmq_oe_orders_pipe.sv rtl/tmq_oe_orders.sv dv/unit/tmq_oe_orders_tb.sv
# Verilator's gate optimization takes many minutes over the orders bench's model functions,
# which it inlines at every call, and lint does not need it
OE_ORDERS_LINT_FLAGS := -fno-gate
OE_ONLY_SOURCES = $(filter-out $(shell grep -hv '^//' $(RTL_F) $(RISK_RTL_F)),$(shell grep -v '^//' $(OE_RTL_F)))
OE_CHAIN_TB_TOP := tmq_oe_chain_tb
OE_CHAIN_SOURCES = -f $(RTL_F) $(RISK_ONLY_SOURCES) $(OE_ONLY_SOURCES) -f $(MACROS_F) dv/model/tmq_model_pkg.sv \
  dv/tb/tmq_tb_pkg.sv dv/tb/tmq_book_source.sv dv/tb/tmq_axi_master.sv dv/risk/tb/tmq_risk_props.sv \
  dv/oe/exchange/tmq_oe_exchange_pkg.sv dv/oe/tb/tmq_oe_tb_pkg.sv dv/oe/tb/tmq_oe_verdict_source.sv \
  dv/oe/tb/tmq_oe_mac_rx_driver.sv dv/oe/tb/tmq_oe_props.sv dv/common/tmq_axi_lite_master.sv \
  dv/oe/chain/tmq_oe_chain_tb.sv
OE_CHAIN_LINT := dv/oe/chain/tmq_oe_chain.vlt

# Unit testbenches, each top with its sources; the chain benches run the builder into the engine
# and the engine through the gate, and the FIFO bench runs the gate's output FIFO at RAM sizes
UNIT_TOPS := $(RECIP_TB_TOP) $(TOKENS_TB_TOP) $(REPLAY_TB_TOP) $(LEVELS_TB_TOP) $(CHAIN_TB_TOP) \
  $(RISK_CHAIN_TB_TOP) $(RISK_FIFO_TB_TOP) $(OE_CONFIG_TB_TOP) $(OE_DECODE_TB_TOP) $(OE_EXCHANGE_TB_TOP) \
  $(OE_SENDQ_TB_TOP) $(OE_TX_TB_TOP) $(OE_SESSION_TB_TOP) $(OE_RX_TB_TOP) $(OE_ORDERS_TB_TOP) \
  $(OE_CHAIN_TB_TOP)
$(RECIP_TB_TOP)_SOURCES := $(RECIP_SOURCES)
$(TOKENS_TB_TOP)_SOURCES := $(TOKENS_SOURCES)
$(REPLAY_TB_TOP)_SOURCES := $(REPLAY_SOURCES)
$(LEVELS_TB_TOP)_SOURCES := $(LEVELS_SOURCES)
$(CHAIN_TB_TOP)_SOURCES = $(CHAIN_SOURCES)
$(RISK_CHAIN_TB_TOP)_SOURCES = $(RISK_CHAIN_SOURCES)
$(RISK_FIFO_TB_TOP)_SOURCES := $(RISK_FIFO_SOURCES)
$(OE_CONFIG_TB_TOP)_SOURCES := $(OE_CONFIG_SOURCES)
$(OE_DECODE_TB_TOP)_SOURCES := $(OE_DECODE_SOURCES)
$(OE_EXCHANGE_TB_TOP)_SOURCES := $(OE_EXCHANGE_SOURCES)
$(OE_SENDQ_TB_TOP)_SOURCES := $(OE_SENDQ_SOURCES)
$(OE_TX_TB_TOP)_SOURCES := $(OE_TX_SOURCES)
$(OE_SESSION_TB_TOP)_SOURCES := $(OE_SESSION_SOURCES)
$(OE_RX_TB_TOP)_SOURCES := $(OE_RX_SOURCES)
$(OE_ORDERS_TB_TOP)_SOURCES := $(OE_ORDERS_SOURCES)
$(OE_CHAIN_TB_TOP)_SOURCES = $(OE_CHAIN_SOURCES)

VERILATOR ?= verilator
SLANG ?= slang
SBY ?= sby
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --timing --quiet --timescale 1ns/1ps lint/verilator.vlt
SLANG_LINT := $(SLANG) --quiet --timescale 1ns/1ps

# ASAP7 platform of the stock flow, slow corner
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
WC_LIB_FILES := $(addprefix $(LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_NAMES = $(basename $(notdir $(shell grep -v "^//" $(MACROS_F))))
MACRO_LIB_FILES = $(foreach name,$(MACRO_NAMES),$(LIB_DIR)/$(name).lib)
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC_FILE := syn/tmq.sdc
BLOCK_SDC_FILE := syn/tmq_block.sdc

include tools/tools.mk
include tools/pnr.mk

# Units laid out by make pnr, one at a time, each as its own top
PNR_UNITS ?= tmq_recip tmq_fairvalue tmq_constraint tmq_inventory tmq_ingress tmq_config tmq_decision
PNR_BOOK_UNITS ?= tmq_book_intake tmq_book_publish tmq_book_config tmq_book_orders tmq_book_levels
PNR_RISK_UNITS ?= tmq_risk_intake tmq_risk_limits tmq_risk_state tmq_risk_output tmq_risk_config

# Blocks that make pnr lays out, for example BLOCK=risk
BLOCK ?= engine book risk
PNR_BLOCK_engine = $(PNR_UNITS)
PNR_BLOCK_book = $(PNR_BOOK_UNITS)
PNR_BLOCK_risk = $(PNR_RISK_UNITS)
PNR_ALL_UNITS = $(foreach block,$(BLOCK),$(PNR_BLOCK_$(block)))

# Read each unit from the file list of its own block
UNIT_RTL_F = $(if $(filter tmq_book_%,$(UNIT)),$(BOOK_RTL_F),$(if $(filter tmq_risk_%,$(UNIT)),$(RISK_RTL_F),$(RTL_F)))
-include $(if $(UNIT),syn/$(UNIT).mk)

.PHONY: all lint lint-engine lint-book lint-risk lint-oe unit test test-engine test-book test-risk test-oe elab \
  elab-engine elab-book elab-risk elab-oe synth synth-book synth-risk synth-oe coverage coverage-engine coverage-book \
  coverage-risk coverage-oe formal mutants pnr pnr-unit gl gl-engine gl-book gl-risk clean

all: lint test elab

lint: lint-engine lint-book lint-risk lint-oe

lint-engine:
	@echo "lint: $(TOP)"
	$(VERILATOR_LINT) --top-module $(TOP) -f $(RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(TOP) -f $(RTL_F) -f $(MACROS_F)
	@echo "lint: $(RECIP_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(RECIP_TB_TOP) $(RECIP_SOURCES)
	$(SLANG_LINT) --top $(RECIP_TB_TOP) $(RECIP_SOURCES)
	@echo "lint: $(TOKENS_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(TOKENS_TB_TOP) $(TOKENS_SOURCES)
	$(SLANG_LINT) --top $(TOKENS_TB_TOP) $(TOKENS_SOURCES)
	@echo "lint: $(REPLAY_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(REPLAY_TB_TOP) $(REPLAY_SOURCES)
	$(SLANG_LINT) --top $(REPLAY_TB_TOP) $(REPLAY_SOURCES)
	@echo "lint: $(TB_TOP)"
	$(VERILATOR_LINT) --top-module $(TB_TOP) -f $(RTL_F) -f $(MACROS_F) -f $(TB_F)
	$(SLANG_LINT) --top $(TB_TOP) -f $(RTL_F) -f $(MACROS_F) -f $(TB_F)
	@echo "lint: 5 engine builds clean"

lint-book:
	@echo "lint: $(BOOK_TOP)"
	$(VERILATOR_LINT) --top-module $(BOOK_TOP) -f $(BOOK_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(BOOK_TOP) -f $(BOOK_RTL_F) -f $(MACROS_F)
	@echo "lint: $(LEVELS_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(LEVELS_TB_TOP) $(LEVELS_SOURCES)
	$(SLANG_LINT) --top $(LEVELS_TB_TOP) $(LEVELS_SOURCES)
	@echo "lint: $(BOOK_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(BOOK_TB_TOP) -f $(BOOK_RTL_F) -f $(MACROS_F) -f $(BOOK_TB_F)
	$(SLANG_LINT) --top $(BOOK_TB_TOP) -f $(BOOK_RTL_F) -f $(MACROS_F) -f $(BOOK_TB_F)
	@echo "lint: $(BOOK_TB_TOP) at the small configuration"
	$(VERILATOR_LINT) -DTMQ_BOOK_SMALL --top-module $(BOOK_TB_TOP) -f $(BOOK_RTL_F) -f $(MACROS_F) -f $(BOOK_TB_F)
	$(SLANG_LINT) -DTMQ_BOOK_SMALL --top $(BOOK_TB_TOP) -f $(BOOK_RTL_F) -f $(MACROS_F) -f $(BOOK_TB_F)
	@echo "lint: 4 builder builds clean"

lint-risk:
	@echo "lint: $(RISK_TOP)"
	$(VERILATOR_LINT) --top-module $(RISK_TOP) -f $(RISK_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(RISK_TOP) -f $(RISK_RTL_F) -f $(MACROS_F)
	@echo "lint: $(RISK_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(RISK_TB_TOP) -f $(RISK_RTL_F) -f $(MACROS_F) -f $(RISK_TB_F)
	$(SLANG_LINT) --top $(RISK_TB_TOP) -f $(RISK_RTL_F) -f $(MACROS_F) -f $(RISK_TB_F)
	@echo "lint: $(RISK_TB_TOP) at the small configuration"
	$(VERILATOR_LINT) -DTMQ_RISK_SMALL --top-module $(RISK_TB_TOP) -f $(RISK_RTL_F) -f $(MACROS_F) -f $(RISK_TB_F)
	$(SLANG_LINT) -DTMQ_RISK_SMALL --top $(RISK_TB_TOP) -f $(RISK_RTL_F) -f $(MACROS_F) -f $(RISK_TB_F)
	@echo "lint: $(RISK_FIFO_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(RISK_FIFO_TB_TOP) $(RISK_FIFO_SOURCES)
	$(SLANG_LINT) --top $(RISK_FIFO_TB_TOP) $(RISK_FIFO_SOURCES)
	@echo "lint: 4 gate builds clean"

lint-oe:
	@echo "lint: $(OE_CONFIG)"
	$(VERILATOR_LINT) --top-module $(OE_CONFIG) -f $(OE_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(OE_CONFIG) -f $(OE_RTL_F) -f $(MACROS_F)
	@echo "lint: $(OE_CONFIG_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(OE_CONFIG_TB_TOP) $(OE_CONFIG_SOURCES)
	$(SLANG_LINT) --top $(OE_CONFIG_TB_TOP) $(OE_CONFIG_SOURCES)
	@echo "lint: $(OE_DECODE)"
	$(VERILATOR_LINT) --top-module $(OE_DECODE) -f $(OE_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(OE_DECODE) -f $(OE_RTL_F) -f $(MACROS_F)
	@echo "lint: $(OE_BUFFERS)"
	$(VERILATOR_LINT) --top-module $(OE_BUFFERS) -f $(OE_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(OE_BUFFERS) -f $(OE_RTL_F) -f $(MACROS_F)
	@echo "lint: $(OE_DECODE_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(OE_DECODE_TB_TOP) $(OE_DECODE_SOURCES)
	$(SLANG_LINT) --top $(OE_DECODE_TB_TOP) $(OE_DECODE_SOURCES)
	@echo "lint: $(OE_EXCHANGE_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(OE_EXCHANGE_TB_TOP) $(OE_EXCHANGE_SOURCES)
	$(SLANG_LINT) --top $(OE_EXCHANGE_TB_TOP) $(OE_EXCHANGE_SOURCES)
	@echo "lint: $(OE_SENDQ)"
	$(VERILATOR_LINT) --top-module $(OE_SENDQ) -f $(OE_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(OE_SENDQ) -f $(OE_RTL_F) -f $(MACROS_F)
	@echo "lint: $(OE_SENDQ_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(OE_SENDQ_TB_TOP) $(OE_SENDQ_SOURCES)
	$(SLANG_LINT) --top $(OE_SENDQ_TB_TOP) $(OE_SENDQ_SOURCES)
	@echo "lint: $(OE_TX)"
	$(VERILATOR_LINT) --top-module $(OE_TX) -f $(OE_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(OE_TX) -f $(OE_RTL_F) -f $(MACROS_F)
	@echo "lint: $(OE_TX_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(OE_TX_TB_TOP) $(OE_TX_SOURCES)
	$(SLANG_LINT) --top $(OE_TX_TB_TOP) $(OE_TX_SOURCES)
	@echo "lint: $(OE_SESSION)"
	$(VERILATOR_LINT) --top-module $(OE_SESSION) -f $(OE_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(OE_SESSION) -f $(OE_RTL_F) -f $(MACROS_F)
	@echo "lint: $(OE_SESSION_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(OE_SESSION_TB_TOP) $(OE_SESSION_SOURCES)
	$(SLANG_LINT) --top $(OE_SESSION_TB_TOP) $(OE_SESSION_SOURCES)
	@echo "lint: $(OE_RX)"
	$(VERILATOR_LINT) --top-module $(OE_RX) -f $(OE_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(OE_RX) -f $(OE_RTL_F) -f $(MACROS_F)
	@echo "lint: $(OE_RX_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(OE_RX_TB_TOP) $(OE_RX_SOURCES)
	$(SLANG_LINT) --top $(OE_RX_TB_TOP) $(OE_RX_SOURCES)
	@echo "lint: $(OE_ORDERS)"
	$(VERILATOR_LINT) --top-module $(OE_ORDERS) -f $(OE_RTL_F) -f $(MACROS_F)
	$(SLANG_LINT) --top $(OE_ORDERS) -f $(OE_RTL_F) -f $(MACROS_F)
	@echo "lint: $(OE_ORDERS_TB_TOP)"
	$(VERILATOR_LINT) $(OE_ORDERS_LINT_FLAGS) --top-module $(OE_ORDERS_TB_TOP) $(OE_ORDERS_SOURCES)
	$(SLANG_LINT) --top $(OE_ORDERS_TB_TOP) $(OE_ORDERS_SOURCES)
	@echo "lint: $(OE_TB_TOP)"
	$(VERILATOR_LINT) --top-module $(OE_TB_TOP) -f $(OE_RTL_F) -f $(MACROS_F) -f $(OE_TB_F)
	$(SLANG_LINT) --top $(OE_TB_TOP) -f $(OE_RTL_F) -f $(MACROS_F) -f $(OE_TB_F)
	@echo "lint: $(OE_CHAIN_TB_TOP)"
	$(VERILATOR_LINT) $(OE_CHAIN_LINT) --top-module $(OE_CHAIN_TB_TOP) $(OE_CHAIN_SOURCES)
	$(SLANG_LINT) --top $(OE_CHAIN_TB_TOP) $(OE_CHAIN_SOURCES)
	@echo "lint: 18 order-entry builds clean"

# Run one unit testbench and add its closing line to the running sums. A bench that exits with
# an error or prints no closing line counts one failure more.
define unit_bench
echo "test: $(1)"; \
log=$(BUILD)/test/$(1).log; \
$(SIM_RUN) --top $(1) $(2) 2>&1 | tee $$log && status=0 || status=1; \
summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || true); \
read bench_pass _ bench_fail _ <<< "$${summary//,/}"; \
bench_pass=$${bench_pass:-0}; bench_fail=$${bench_fail:-0}; \
if [ -z "$$summary" ] || [ "$$status" -ne 0 ]; then bench_fail=$$((bench_fail + 1)); fi; \
unit_pass=$$((unit_pass + bench_pass)); unit_fail=$$((unit_fail + bench_fail));
endef

unit:
	@mkdir -p $(BUILD)/test
	@unit_pass=0; unit_fail=0; \
	  $(foreach top,$(UNIT_TOPS),$(call unit_bench,$(top),$($(top)_SOURCES))) \
	  echo "$$unit_pass $$unit_fail" > $(BUILD)/test/unit.count; \
	  echo "test: unit benches $$unit_pass passed, $$unit_fail failed"; \
	  [ "$$unit_fail" -eq 0 ]

# Top-level lists of the three blocks
test-engine:
	@mkdir -p $(BUILD)/test
	@echo "test: engine top-level list"
	@$(PYTHON) dv/run_tests.py 2>&1 | tee $(BUILD)/test/top.log

test-book:
	@mkdir -p $(BUILD)/test
	@echo "test: builder top-level list"
	@TMQ_SIM="$(BOOK_SIM)" TMQ_SIM_RANDOM_ARGS="$(BOOK_SIM_RANDOM_ARGS)" \
	  TMQ_SIM_SMALL_ARGS="$(BOOK_SIM_SMALL_ARGS)" TMQ_TEST_DIR=$(BUILD)/test/book \
	  $(PYTHON) dv/run_tests.py --list dv/book/tests.list 2>&1 | tee $(BUILD)/test/book.log

test-risk:
	@mkdir -p $(BUILD)/test
	@echo "test: gate top-level list"
	@TMQ_SIM="$(RISK_SIM)" TMQ_SIM_RANDOM_ARGS="$(RISK_SIM_RANDOM_ARGS)" \
	  TMQ_SIM_SMALL_ARGS="$(RISK_SIM_SMALL_ARGS)" TMQ_TEST_DIR=$(BUILD)/test/risk \
	  $(PYTHON) dv/run_tests.py --list dv/risk/tests.list 2>&1 | tee $(BUILD)/test/risk.log

test-oe:
	@mkdir -p $(BUILD)/test
	@echo "test: order-entry top-level list"
	@TMQ_SIM="$(OE_SIM)" TMQ_SIM_RANDOM_ARGS="$(OE_SIM_RANDOM_ARGS)" TMQ_TEST_DIR=$(BUILD)/test/oe \
	  $(PYTHON) dv/run_tests.py --list dv/oe/tests.list 2>&1 | tee $(BUILD)/test/oe.log

# Run the unit benches and the four top-level lists side by side, then sum them into one
# closing line. A part that leaves no count counts one failure.
TEST_PARTS := unit test-engine test-book test-risk test-oe
TEST_LOGS = top book risk oe

test:
	@rm -f $(BUILD)/test/summary.txt $(BUILD)/test/unit.count $(BUILD)/test/top.log $(BUILD)/test/book.log \
	  $(BUILD)/test/risk.log $(BUILD)/test/oe.log
	@$(MAKE) --no-print-directory -k -j $(words $(TEST_PARTS)) --output-sync=line $(TEST_PARTS) || true
	@if [ -f $(BUILD)/test/unit.count ]; then read unit_pass unit_fail < $(BUILD)/test/unit.count; \
	  else echo "test: unit benches gave no result"; unit_pass=0; unit_fail=1; fi; \
	  passed=$$unit_pass; failed=$$unit_fail; \
	  for log in $(TEST_LOGS); do \
	    summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/test/$$log.log 2>/dev/null | tail -n 1 || true); \
	    if [ -z "$$summary" ]; then echo "test: $$log list gave no result"; summary="0 passed, 1 failed"; fi; \
	    read list_pass _ list_fail _ <<< "$${summary//,/}"; \
	    passed=$$((passed + list_pass)); failed=$$((failed + list_fail)); \
	  done; \
	  echo "$$passed passed, $$failed failed" | tee $(BUILD)/test/summary.txt; \
	  [ "$$failed" -eq 0 ]

elab: elab-engine elab-book elab-risk elab-oe

elab-book:
	@mkdir -p $(BUILD)/elab-book
	@echo "elab: $(BOOK_TOP) with the chip rules, no latches"
	$(ELAB_BOOK_RUN) 2>&1 | tee $(BUILD)/elab-book/elab.log
	$(PYTHON) tools/hooks/run_record.py $(BUILD)/elab-book/run.json

elab-risk:
	@mkdir -p $(BUILD)/elab-risk
	@echo "elab: $(RISK_TOP) with the chip rules, no latches"
	$(ELAB_RISK_RUN) 2>&1 | tee $(BUILD)/elab-risk/elab.log
	$(PYTHON) tools/hooks/run_record.py $(BUILD)/elab-risk/run.json

elab-oe:
	@mkdir -p $(BUILD)/elab-oe
	@echo "elab: $(OE_TOP) with the chip rules, no latches"
	$(ELAB_OE_RUN) 2>&1 | tee $(BUILD)/elab-oe/elab.log
	$(PYTHON) tools/hooks/run_record.py $(BUILD)/elab-oe/run.json

elab-engine:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP) with the chip rules, no latches"
	$(ELAB_RUN) 2>&1 | tee $(BUILD)/elab/elab.log
	$(PYTHON) tools/hooks/run_record.py $(BUILD)/elab/run.json

synth:
	@mkdir -p $(BUILD)/synth
	@echo "synth: $(TOP) at the slow corner, 575 MHz"
	$(SYNTH_RUN) 2>&1 | tee $(BUILD)/synth/synth.log
	$(PYTHON) tools/hooks/run_record.py $(BUILD)/synth/run.json
	@echo "synth: reports in $(BUILD)/synth"

synth-book:
	@mkdir -p $(BUILD)/synth-book
	@echo "synth: $(BOOK_TOP) at the slow corner, 575 MHz"
	$(BOOK_SYNTH_RUN) 2>&1 | tee $(BUILD)/synth-book/synth.log
	$(PYTHON) tools/hooks/run_record.py $(BUILD)/synth-book/run.json
	@echo "synth: reports in $(BUILD)/synth-book"

synth-risk:
	@mkdir -p $(BUILD)/synth-risk
	@echo "synth: $(RISK_TOP) at the slow corner, 575 MHz"
	$(RISK_SYNTH_RUN) 2>&1 | tee $(BUILD)/synth-risk/synth.log
	$(PYTHON) tools/hooks/run_record.py $(BUILD)/synth-risk/run.json
	@echo "synth: reports in $(BUILD)/synth-risk"

synth-oe:
	@mkdir -p $(BUILD)/synth-oe
	@echo "synth: $(OE_TOP) at the slow corner, 575 MHz"
	$(OE_SYNTH_RUN) 2>&1 | tee $(BUILD)/synth-oe/synth.log
	$(PYTHON) tools/hooks/run_record.py $(BUILD)/synth-oe/run.json
	@echo "synth: reports in $(BUILD)/synth-oe"

# Lay out every unit, then judge all reports together, so one failing unit does not hide the rest
pnr:
	@for block in $(BLOCK); do \
	  case $$block in engine|book|risk) ;; *) echo "pnr: unknown block $$block, use engine, book or risk"; exit 1;; esac; \
	done
	@for unit in $(PNR_ALL_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || echo "pnr: $$unit stopped early"; \
	done
	$(PYTHON) scripts/pnr_check.py $(BUILD)/pnr $(PNR_ALL_UNITS)

# One unit from RTL to the routed netlist and its equivalence check
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: set UNIT"; exit 1; }
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_SYNTH_DIR) $(PNR_RESULTS)
	@date +%s > $(PNR_DIR)/start.txt
	@echo "pnr: $(UNIT) synthesis"
	$(UNIT_SYNTH_RUN) > $(PNR_SYNTH_DIR)/synth.log 2>&1
	$(PYTHON) tools/hooks/run_record.py $(PNR_SYNTH_DIR)/run.json
	cp $(PNR_SYNTH_DIR)/$(UNIT).v $(PNR_RESULTS)/1_2_yosys.v
	cp $(SDC_FILE) $(PNR_RESULTS)/1_2_yosys.sdc
	$(if $(TRIM_MACRO_RAILS),$(PYTHON) syn/trim_macro_rails.py $(PNR_FLOW_DIR)/macros \
	  $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef))
	@echo "pnr: $(UNIT) layout"
	$(UNIT_LAYOUT_RUN) > $(PNR_DIR)/layout.log 2>&1
	@echo "pnr: $(UNIT) equivalence"
	$(UNIT_EQUIV_PREPARE)
	$(UNIT_EQUIV_RUN)
	@date +%s > $(PNR_DIR)/end.txt
	@echo "pnr: $(UNIT) done"

# One top-level test of each block on its netlist of make synth, synth-book or synth-risk, which
# also checks that the control outputs are known at every edge out of reset
GL_NETLIST ?= $(BUILD)/synth/$(TOP).v
GL_TEST ?= smoke
GL_CHECK := dv/gl/tmq_gl_check.sv
BOOK_GL_NETLIST ?= $(BUILD)/synth-book/$(BOOK_TOP).v
BOOK_GL_TEST ?= book_smoke
BOOK_GL_CHECK := dv/gl/tmq_book_gl_check.sv
RISK_GL_NETLIST ?= $(BUILD)/synth-risk/$(RISK_TOP).v
RISK_GL_TEST ?= risk_smoke
RISK_GL_CHECK := dv/gl/tmq_risk_gl_check.sv

# Run every block's even when another's fails
gl:
	@status=0; \
	  $(MAKE) --no-print-directory gl-engine || status=1; \
	  $(MAKE) --no-print-directory gl-book || status=1; \
	  $(MAKE) --no-print-directory gl-risk || status=1; \
	  exit $$status

gl-engine:
	@test -f $(GL_NETLIST) || { echo "gl: no netlist $(GL_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/gl
	@echo "gl: $(GL_TEST) on $(GL_NETLIST) from unknown values"
	$(GL_RUN) 2>&1 | tee $(BUILD)/gl/$(GL_TEST).log
	@grep -q "^TEST $(GL_TEST) PASSED" $(BUILD)/gl/$(GL_TEST).log || { echo "gl: $(GL_TEST) did not pass"; exit 1; }
	@echo "gl: $(GL_TEST) passed with every control output known out of reset"

gl-book:
	@test -f $(BOOK_GL_NETLIST) || { echo "gl: no netlist $(BOOK_GL_NETLIST), run make synth-book first"; exit 1; }
	@mkdir -p $(BUILD)/gl-book
	@echo "gl: $(BOOK_GL_TEST) on $(BOOK_GL_NETLIST) from unknown values"
	$(BOOK_GL_RUN) 2>&1 | tee $(BUILD)/gl-book/$(BOOK_GL_TEST).log
	@grep -q "^TEST $(BOOK_GL_TEST) PASSED" $(BUILD)/gl-book/$(BOOK_GL_TEST).log || \
	  { echo "gl: $(BOOK_GL_TEST) did not pass"; exit 1; }
	@echo "gl: $(BOOK_GL_TEST) passed with every control output known out of reset"

gl-risk:
	@test -f $(RISK_GL_NETLIST) || { echo "gl: no netlist $(RISK_GL_NETLIST), run make synth-risk first"; exit 1; }
	@mkdir -p $(BUILD)/gl-risk
	@echo "gl: $(RISK_GL_TEST) on $(RISK_GL_NETLIST) from unknown values"
	$(RISK_GL_RUN) 2>&1 | tee $(BUILD)/gl-risk/$(RISK_GL_TEST).log
	@grep -q "^TEST $(RISK_GL_TEST) PASSED" $(BUILD)/gl-risk/$(RISK_GL_TEST).log || \
	  { echo "gl: $(RISK_GL_TEST) did not pass"; exit 1; }
	@echo "gl: $(RISK_GL_TEST) passed with every control output known out of reset"

# Judge each block on its own, side by side, and run every block's even when another's falls
# short
coverage:
	@$(MAKE) --no-print-directory -k -j 4 --output-sync=line coverage-engine coverage-book coverage-risk coverage-oe

# Jobs of each coverage build's C++ compile, 0 for one per core. Verilator leaves its compile
# to the job slots of a calling make when it finds any. The blocks hold those slots while they
# run side by side, which left each build compiling one file at a time, so the builds are
# started without them.
COVERAGE_BUILD_JOBS ?= 0
COVERAGE_VERILATOR = MAKEFLAGS= $(VERILATOR)

# Build the engine's C++ at the simulator's default optimization, because its long tests run four
# to five times faster than at -O0
coverage-engine:
	@mkdir -p $(BUILD)/coverage
	@echo "coverage: build $(TB_TOP) with line and branch coverage"
	$(COVERAGE_VERILATOR) --binary --timing --assert --coverage-line --coverage-user --x-assign unique --x-initial unique \
	  --timescale 1ns/1ps -Wno-fatal lint/verilator.vlt --top-module $(TB_TOP) \
	  -f $(RTL_F) -f $(MACROS_F) -f $(TB_F) \
	  --Mdir $(BUILD)/coverage/obj -o V$(TB_TOP) -j $(COVERAGE_BUILD_JOBS)
	rm -f $(BUILD)/coverage/*.dat
	@status=0; \
	  TMQ_SIM="$(BUILD)/coverage/obj/V$(TB_TOP)" TMQ_SIM_RANDOM_ARGS= TMQ_TEST_DIR=$(BUILD)/coverage/logs \
	  TMQ_SIM_ARGS="+verilator+seed+{seed} +verilator+rand+reset+2 +verilator+coverage+file+$(BUILD)/coverage/{test}_{seed}.dat" \
	  $(PYTHON) dv/run_tests.py --build coverage || status=1; \
	  verilator_coverage --write-info $(BUILD)/coverage/coverage.info $(BUILD)/coverage/*.dat; \
	  verilator_coverage --annotate $(BUILD)/coverage/annotated $(BUILD)/coverage/*.dat > /dev/null; \
	  $(PYTHON) scripts/coverage.py --block engine $(BUILD)/coverage/coverage.info $(BUILD)/coverage/*.dat | tee $(BUILD)/coverage/summary.txt || status=1; \
	  exit $$status

# The builder's cover points sit in a module bound into its top, built only here
BOOK_COVER := dv/book/tb/tmq_book_cover.sv

# Compile the builder's coverage C++ without optimization. The build then takes about a minute
# instead of about ten, and the short builder tests do not need the speed.
BOOK_COVERAGE_BUILD = $(COVERAGE_VERILATOR) --binary --timing --assert --coverage-line --coverage-user --x-assign unique \
  --x-initial unique --timescale 1ns/1ps -Wno-fatal lint/verilator.vlt --top-module $(BOOK_TB_TOP) \
  -f $(BOOK_RTL_F) -f $(MACROS_F) -f $(BOOK_TB_F) $(BOOK_COVER) -o V$(BOOK_TB_TOP) -j $(COVERAGE_BUILD_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
BOOK_COVERAGE_ARGS = +verilator+seed+{seed} +verilator+rand+reset+2 \
  +verilator+coverage+file+$(BUILD)/coverage-book/{test}_{seed}.dat

# Tests marked small need a testbench built with the small sizes, so they run from a second build
coverage-book:
	@mkdir -p $(BUILD)/coverage-book
	@echo "coverage: build $(BOOK_TB_TOP) with line and branch coverage, at both configurations"
	$(BOOK_COVERAGE_BUILD) -DTMQ_BOOK_SMALL --Mdir $(BUILD)/coverage-book/obj-small \
	  > $(BUILD)/coverage-book/build-small.log 2>&1 & small=$$!; \
	  $(BOOK_COVERAGE_BUILD) --Mdir $(BUILD)/coverage-book/obj && status=0 || status=1; \
	  wait $$small || { status=1; cat $(BUILD)/coverage-book/build-small.log; }; \
	  exit $$status
	grep -vw small dv/book/tests.list > $(BUILD)/coverage-book/default.list
	grep -w small dv/book/tests.list > $(BUILD)/coverage-book/small.list
	rm -f $(BUILD)/coverage-book/*.dat
	@status=0; \
	  TMQ_SIM="$(BUILD)/coverage-book/obj/V$(BOOK_TB_TOP)" TMQ_SIM_RANDOM_ARGS= TMQ_TEST_DIR=$(BUILD)/coverage-book/logs \
	  TMQ_SIM_ARGS="$(BOOK_COVERAGE_ARGS)" \
	  $(PYTHON) dv/run_tests.py --build coverage --list $(BUILD)/coverage-book/default.list || status=1; \
	  TMQ_SIM="$(BUILD)/coverage-book/obj-small/V$(BOOK_TB_TOP)" TMQ_SIM_RANDOM_ARGS= TMQ_SIM_SMALL_ARGS= \
	  TMQ_TEST_DIR=$(BUILD)/coverage-book/logs-small TMQ_SIM_ARGS="$(BOOK_COVERAGE_ARGS)" \
	  $(PYTHON) dv/run_tests.py --build coverage --list $(BUILD)/coverage-book/small.list || status=1; \
	  verilator_coverage --write-info $(BUILD)/coverage-book/coverage.info $(BUILD)/coverage-book/*.dat; \
	  verilator_coverage --annotate $(BUILD)/coverage-book/annotated $(BUILD)/coverage-book/*.dat > /dev/null; \
	  $(PYTHON) scripts/coverage.py --block book $(BUILD)/coverage-book/coverage.info $(BUILD)/coverage-book/*.dat | tee $(BUILD)/coverage-book/summary.txt || status=1; \
	  exit $$status

# The gate's cover points sit in a module bound into its top, built only here. Its C++ is
# compiled unoptimized, as the builder's is.
RISK_COVER := dv/risk/tb/tmq_risk_cover.sv
RISK_COVERAGE_BUILD = $(COVERAGE_VERILATOR) --binary --timing --assert --coverage-line --coverage-user --x-assign unique \
  --x-initial unique --timescale 1ns/1ps -Wno-fatal lint/verilator.vlt --top-module $(RISK_TB_TOP) \
  -f $(RISK_RTL_F) -f $(MACROS_F) -f $(RISK_TB_F) $(RISK_COVER) -o V$(RISK_TB_TOP) -j $(COVERAGE_BUILD_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
RISK_COVERAGE_ARGS = +verilator+seed+{seed} +verilator+rand+reset+2 \
  +verilator+coverage+file+$(BUILD)/coverage-risk/{test}_{seed}.dat

# Tests marked small run from a second build at the small sizes, as the builder's do. The small
# list is skipped while it is empty.
coverage-risk:
	@mkdir -p $(BUILD)/coverage-risk
	@echo "coverage: build $(RISK_TB_TOP) with line and branch coverage, at both configurations"
	$(RISK_COVERAGE_BUILD) -DTMQ_RISK_SMALL --Mdir $(BUILD)/coverage-risk/obj-small \
	  > $(BUILD)/coverage-risk/build-small.log 2>&1 & small=$$!; \
	  $(RISK_COVERAGE_BUILD) --Mdir $(BUILD)/coverage-risk/obj && status=0 || status=1; \
	  wait $$small || { status=1; cat $(BUILD)/coverage-risk/build-small.log; }; \
	  exit $$status
	grep -vw small dv/risk/tests.list > $(BUILD)/coverage-risk/default.list
	grep -v '^#' dv/risk/tests.list | grep -w small > $(BUILD)/coverage-risk/small.list || true
	rm -f $(BUILD)/coverage-risk/*.dat
	@status=0; \
	  TMQ_SIM="$(BUILD)/coverage-risk/obj/V$(RISK_TB_TOP)" TMQ_SIM_RANDOM_ARGS= TMQ_TEST_DIR=$(BUILD)/coverage-risk/logs \
	  TMQ_SIM_ARGS="$(RISK_COVERAGE_ARGS)" \
	  $(PYTHON) dv/run_tests.py --build coverage --list $(BUILD)/coverage-risk/default.list || status=1; \
	  if [ -s $(BUILD)/coverage-risk/small.list ]; then \
	    TMQ_SIM="$(BUILD)/coverage-risk/obj-small/V$(RISK_TB_TOP)" TMQ_SIM_RANDOM_ARGS= TMQ_SIM_SMALL_ARGS= \
	    TMQ_TEST_DIR=$(BUILD)/coverage-risk/logs-small TMQ_SIM_ARGS="$(RISK_COVERAGE_ARGS)" \
	    $(PYTHON) dv/run_tests.py --build coverage --list $(BUILD)/coverage-risk/small.list || status=1; \
	  fi; \
	  verilator_coverage --write-info $(BUILD)/coverage-risk/coverage.info $(BUILD)/coverage-risk/*.dat; \
	  verilator_coverage --annotate $(BUILD)/coverage-risk/annotated $(BUILD)/coverage-risk/*.dat > /dev/null; \
	  $(PYTHON) scripts/coverage.py --block risk $(BUILD)/coverage-risk/coverage.info $(BUILD)/coverage-risk/*.dat | tee $(BUILD)/coverage-risk/summary.txt || status=1; \
	  exit $$status

# The order-entry cover points sit in a module bound into its top, built only here. Its C++ is
# compiled unoptimized, as the gate's is.
OE_COVER := dv/oe/tb/tmq_oe_cover.sv
OE_COVERAGE_BUILD = $(COVERAGE_VERILATOR) --binary --timing --assert --coverage-line --coverage-user --x-assign unique \
  --x-initial unique --timescale 1ns/1ps -Wno-fatal lint/verilator.vlt --top-module $(OE_TB_TOP) \
  -f $(OE_RTL_F) -f $(MACROS_F) -f $(OE_TB_F) $(OE_COVER) -o V$(OE_TB_TOP) -j $(COVERAGE_BUILD_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
OE_COVERAGE_ARGS = +verilator+seed+{seed} +verilator+rand+reset+2 \
  +verilator+coverage+file+$(BUILD)/coverage-oe/{test}_{seed}.dat

coverage-oe:
	@mkdir -p $(BUILD)/coverage-oe
	@echo "coverage: build $(OE_TB_TOP) with line and branch coverage"
	$(OE_COVERAGE_BUILD) --Mdir $(BUILD)/coverage-oe/obj > $(BUILD)/coverage-oe/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/coverage-oe/build.log; exit 1; }
	rm -f $(BUILD)/coverage-oe/*.dat
	@status=0; \
	  TMQ_SIM="$(BUILD)/coverage-oe/obj/V$(OE_TB_TOP)" TMQ_SIM_RANDOM_ARGS= TMQ_TEST_DIR=$(BUILD)/coverage-oe/logs \
	  TMQ_SIM_ARGS="$(OE_COVERAGE_ARGS)" \
	  $(PYTHON) dv/run_tests.py --build coverage --list dv/oe/tests.list || status=1; \
	  verilator_coverage --write-info $(BUILD)/coverage-oe/coverage.info $(BUILD)/coverage-oe/*.dat; \
	  verilator_coverage --annotate $(BUILD)/coverage-oe/annotated $(BUILD)/coverage-oe/*.dat > /dev/null; \
	  $(PYTHON) scripts/coverage.py --block oe $(BUILD)/coverage-oe/coverage.info $(BUILD)/coverage-oe/*.dat | tee $(BUILD)/coverage-oe/summary.txt || status=1; \
	  exit $$status

# The wider proofs take longer than CI allows: FORMAL_TASKS="prove prove_wide cover" runs them
FORMAL_TASKS ?= prove cover

# Run every proof at once, each into a log of its own, and fail if any of them fails. A proof
# listed in formal/known_failures.txt whose assertion fails is reported as known; an unreached
# cover, an error, a time-out or an undecided run of it still fails.
formal:
	@mkdir -p $(BUILD)/formal
	@pids=""; for job in formal/*/*.sby; do \
	  name=$$(basename $$job .sby); \
	  echo "formal: $$name started"; \
	  (cd $$(dirname $$job) && $(SBY) -f --prefix $(abspath $(BUILD))/formal/$$name $$name.sby $(FORMAL_TASKS)) \
	    > $(BUILD)/formal/$$name.log 2>&1 & pids="$$pids $$!:$$name"; \
	done; \
	status=0; for entry in $$pids; do \
	  name=$${entry#*:}; \
	  known=$$(grep -E "^$$name " formal/known_failures.txt 2>/dev/null | cut -d' ' -f2- || true); \
	  if wait $${entry%%:*}; then \
	    echo "formal: $$name passed$${known:+ (listed as known failing, now passes)}"; \
	  elif [ -n "$$known" ] && grep -q "DONE (FAIL" $(BUILD)/formal/$$name.log && \
	    grep -q "failed assertion" $(BUILD)/formal/$$name.log && \
	    ! grep -q "unreached cover\|DONE (ERROR\|DONE (TIMEOUT\|DONE (UNKNOWN" $(BUILD)/formal/$$name.log; then \
	    echo "formal: $$name KNOWN, its assertion fails as listed: $$known"; \
	  else echo "formal: $$name FAILED, see $(BUILD)/formal/$$name.log"; tail -n 20 $(BUILD)/formal/$$name.log; status=1; fi; \
	done; \
	exit $$status

# MUTANT_IDS picks rows of the table, for example MUTANT_IDS="31 32". The builder's, the
# gate's and the order-entry rows run on their own testbenches, whose commands go in variables
# of their own. Each row's copy of the tree is placed under $(BUILD)/mutants.
MUTANT_JOBS ?= $(shell nproc)
MUTANT_IDS ?=

mutants:
	TMQ_BOOK_SIM="$(BOOK_SIM)" TMQ_RISK_SIM="$(RISK_SIM)" TMQ_OE_SIM="$(OE_SIM)" \
	  $(PYTHON) scripts/mutants.py --build $(BUILD) run --jobs $(MUTANT_JOBS) $(MUTANT_IDS)

# Protocol models, run outside CI. A model passes only when its checker exits 0 within the limit
# and its summary says that no error was found, so a run cut short by the limit fails.
MODELS := tmq_oe_messages tmq_oe_transmit
RUMUR ?= rumur
MODEL_CC ?= cc -O2 -mcx16 -pthread
MODEL_THREADS ?= 2
MODEL_LIMIT ?= 300

.PHONY: model

model:
	@command -v $(RUMUR) > /dev/null || { echo "model: installing rumur"; \
	  apt-get install -y rumur || { apt-get update && apt-get install -y rumur; }; }
	@mkdir -p $(BUILD)/model
	@status=0; for name in $(MODELS); do \
	  log=$(BUILD)/model/$$name.log; \
	  echo "model: $$name generating and compiling the checker"; \
	  if ! $(RUMUR) --threads $(MODEL_THREADS) --colour off --deadlock-detection stuck \
	      --output $(BUILD)/model/$$name.c model/$$name.m \
	    || ! $(MODEL_CC) -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c; then \
	    echo "model: $$name FAILED to build"; status=1; continue; \
	  fi; \
	  echo "model: $$name checking, limit $(MODEL_LIMIT) s"; \
	  start=$$(date +%s); \
	  timeout $(MODEL_LIMIT) $(BUILD)/model/$$name > $$log 2>&1 && code=0 || code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  explored=$$(grep -E '^\s*[0-9]+ states, [0-9]+ rules fired in [0-9]+s\.' $$log | tail -n 1 | sed 's/^\s*//' || true); \
	  if [ $$code -eq 124 ]; then \
	    echo "model: $$name FAILED, still running at the $(MODEL_LIMIT) s limit"; status=1; \
	  elif [ $$code -eq 0 ] && grep -q 'No error found' $$log && ! grep -q 'error(s) found' $$log \
	      && [ -n "$$explored" ]; then \
	    echo "model: $$name passed, $$explored ($$seconds s wall)"; \
	  else \
	    echo "model: $$name FAILED with exit $$code, trace in $$log"; \
	    grep -A 3 'error trace for the error' $$log || tail -n 20 $$log; status=1; \
	  fi; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
