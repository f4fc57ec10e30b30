# Gwangju-DSP build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang

include tools/tools.mk

COMMON_MODULES := gj_rst_sync gj_fifo gj_rr_arb gj_ram_1rw gj_ram_1r1w
COMMON_FILES := rtl/gj_pkg.sv $(shell cat rtl/common/common.f)
LINT_WAIVERS := rtl/common/lint_waivers.vlt

# Stop at once when a tool is missing
need = $(foreach tool,$(1),$(if $(shell command -v $(tool)),,$(error $(tool) not found on PATH)))

.PHONY: all lint lint-common lint-large lint-small test elab elab-common model synth pnr clean

all: lint test elab

# Lint each shipped build
lint: lint-common lint-large lint-small

lint-common:
	$(call need,$(VERILATOR) $(SLANG))
	@for module in $(COMMON_MODULES); do \
	  echo "lint $$module"; \
	  $(VERILATOR) --lint-only -Wall --quiet-stats $(LINT_WAIVERS) $(COMMON_FILES) --top-module $$module; \
	  $(SLANG) -q $(COMMON_FILES) --top $$module; \
	done
	@echo "lint $(COMMON_MODULES) on ASAP7 macro models"
	$(VERILATOR) --lint-only -Wall --quiet-stats -DGJ_ASAP7_MACROS $(LINT_WAIVERS) $(COMMON_FILES) \
	  -f rtl/common/asap7_models.f --top-module gj_ram_1rw -GDepth=512 -GWidth=512 -GByteWrite=1
	$(SLANG) -q -DGJ_ASAP7_MACROS $(COMMON_FILES) -f rtl/common/asap7_models.f --top gj_ram_1rw \
	  -GDepth=2048 -GWidth=256
	$(SLANG) -q -DGJ_ASAP7_MACROS $(COMMON_FILES) -f rtl/common/asap7_models.f --top gj_ram_1r1w \
	  -GDepth=32 -GWidth=256

lint-large:
	$(call need,$(VERILATOR) $(SLANG))
	@echo "lint gj_dsp (large build)"
	$(VERILATOR) --lint-only -Wall --quiet-stats $(LINT_WAIVERS) -f rtl/gj_large.f --top-module gj_dsp
	$(SLANG) -q -f rtl/gj_large.f --top gj_dsp

lint-small:
	$(call need,$(VERILATOR) $(SLANG))
	@echo "lint gj_dsp_small (small build)"
	$(VERILATOR) --lint-only -Wall --quiet-stats $(LINT_WAIVERS) -f rtl/gj_small.f --top-module gj_dsp_small
	$(SLANG) -q -f rtl/gj_small.f --top gj_dsp_small

# Self-checking tests from dv/tests/*.list
test:
	$(call need,$(SIM_TOOLS) timeout)
	dv/run_tests.sh $(BUILD)/test

# Elaboration without latches, loops or bad drivers
elab: elab-common
	$(call need,$(ELAB_TOOLS))
	@echo "elab gj_dsp"
	$(call elab_cmd,gj_dsp,rtl/gj_large.f)

elab-common:
	$(call need,$(ELAB_TOOLS))
	@mkdir -p $(BUILD)
	@printf 'rtl/gj_pkg.sv\n-f rtl/common/common.f\n' > $(BUILD)/common.f
	@for module in $(COMMON_MODULES); do \
	  echo "elab $$module"; \
	  $(call elab_cmd,$$module,$(BUILD)/common.f); \
	done

# Protocol models
model:
	$(call need,rumur cc)
	sh model/run.sh

# Synthesis of the large build at 400 MHz
synth:
	$(call need,$(SYNTH_TOOLS))
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to OpenROAD-flow-scripts for the ASAP7 libraries))
	@mkdir -p $(BUILD)/synth
	$(call synth_cmd,gj_dsp,rtl/gj_large.f,syn/gj_dsp.sdc,$(BUILD)/synth) > $(BUILD)/synth/gj_dsp.log
	@cat $(BUILD)/synth/gj_dsp.area.rpt $(BUILD)/synth/gj_dsp.slack.rpt $(BUILD)/synth/gj_dsp.groups.rpt

pnr:
	@echo "pnr: place and route is not written yet" >&2
	@exit 1

# Coverage, proofs and mutants
.PHONY: coverage formal mutants

coverage:
	$(call need,$(VERILATOR) verilator_coverage python3)
	python3 dv/coverage/run.py $(BUILD)/coverage

formal:
	$(call need,sby yosys)
	dv/formal/run.sh $(BUILD)/formal

mutants:
	$(call need,$(SIM_TOOLS) python3 git timeout)
	dv/mutants/run.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
