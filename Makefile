# Gwangju-DSP build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang

include tools/tools.mk

COMMON_MODULES := gj_rst_sync gj_fifo gj_rr_arb gj_prefix_add gj_ram_1rw gj_ram_1r1w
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
	@echo "elab gj_dsp_small"
	$(call elab_cmd,gj_dsp_small,rtl/gj_small.f)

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

# Layout unit by unit from one config and one SDC
# Largest first, so that parallel jobs end together
PNR_UNITS ?= lsu_small vmac scalar fetch vrf_small dma issue valu agu ctrl sched host
PNR_CORES ?= 3
PNR_JOBS ?= 1
PNR_TIMEOUT ?= 3600
PNR_DIR = $(BUILD)/pnr

pnr_top_host := gj_host
pnr_files_host := rtl/host/host.f
pnr_top_sched := gj_sched
pnr_files_sched := rtl/sched/sched.f
# Size the scheduler's die for its 5,930 pins with a lower utilization
pnr_utilization_sched := 20
pnr_top_agu := gj_agu
pnr_files_agu := rtl/agu/agu.f
# Size the address unit's die for its 8,992 pins
pnr_utilization_agu := 30
pnr_top_ctrl := gj_ctrl
pnr_files_ctrl := rtl/ctrl/ctrl.f
pnr_top_ctrl_small := gj_ctrl
pnr_files_ctrl_small := rtl/ctrl/ctrl.f
pnr_params_ctrl_small := Cfg=gj_pkg::GjSmallCfg
pnr_top_fetch := gj_fetch
pnr_files_fetch := rtl/fetch/fetch.f
pnr_top_fetch_small := gj_fetch
pnr_files_fetch_small := rtl/fetch/fetch.f
pnr_params_fetch_small := Cfg=gj_pkg::GjSmallCfg
pnr_top_scalar := gj_scalar
pnr_files_scalar := rtl/scalar/scalar.f
# Allow the scalar unit and the DMA 90 minutes, as the scalar unit's flow took 44 on two threads
pnr_timeout_scalar := 5400
pnr_top_scalar_small := gj_scalar
pnr_files_scalar_small := rtl/scalar/scalar.f
pnr_params_scalar_small := Cfg=gj_pkg::GjSmallCfg
pnr_top_dma := gj_dma
pnr_files_dma := rtl/dma/dma.f
pnr_timeout_dma := 5400
pnr_top_dma_small := gj_dma
pnr_files_dma_small := rtl/dma/dma.f
pnr_params_dma_small := Cfg=gj_pkg::GjSmallCfg axi_req_t=gj_pkg::gj_dma_req_small_t axi_rsp_t=gj_pkg::gj_dma_rsp_small_t
pnr_top_valu := gj_valu
pnr_files_valu := rtl/valu/valu.f
# Size the vector ALU's die for its 10,828 pins
pnr_utilization_valu := 25
pnr_top_issue := gj_issue_unit
pnr_files_issue := syn/pnr/issue.f
pnr_top_dec_small := gj_dec
pnr_files_dec_small := rtl/dec/dec.f
pnr_params_dec_small := Cfg=gj_pkg::GjSmallCfg
pnr_top_lsu_small := gj_lsu
pnr_files_lsu_small := rtl/lsu/lsu.f
pnr_params_lsu_small := Cfg=gj_pkg::GjSmallCfg
# Allow the load-store unit two hours at small sizes, as its flow took 87 minutes on two threads
pnr_timeout_lsu_small := 7200
pnr_top_vrf := gj_vrf
pnr_files_vrf := rtl/vrf/vrf.f
pnr_top_vrf_small := gj_vrf
pnr_files_vrf_small := rtl/vrf/vrf.f
pnr_params_vrf_small := Cfg=gj_pkg::GjSmallCfg
# Allow the largest units two hours, as the register file's layout passed 40 minutes on a loaded machine
pnr_timeout_vrf_small := 7200
pnr_top_vmac := gj_vmac
pnr_files_vmac := rtl/vmac/vmac.f
# Allow the full-size vector MAC two hours, as its flow took 57 minutes on two threads
pnr_timeout_vmac := 7200
pnr_top_vmac_small := gj_vmac
pnr_files_vmac_small := rtl/vmac/vmac.f
pnr_params_vmac_small := Cfg=gj_pkg::GjSmallCfg
pnr_timeout_vmac_small := 7200
pnr_top_lsu_layout := gj_lsu
pnr_files_lsu_layout := rtl/lsu/lsu.f
pnr_params_lsu_layout := Cfg=gj_pkg::GjLayoutCfg
pnr_timeout_lsu_layout := 7200

.PHONY: pnr-units pnr-unit pnr-gate

pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-units || status=1; \
	$(MAKE) --no-print-directory pnr-gate || status=1; \
	exit $$status

pnr-units:
	$(call need,$(PNR_TOOLS) python3 timeout)
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to OpenROAD-flow-scripts))
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_DIR)/summary.jsonl $(PNR_DIR)/verdicts.txt $(PNR_DIR)/failed.txt
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time, each unit's output in $(PNR_DIR)/UNIT.log"
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory pnr-unit PNR_UNIT={} > $(PNR_DIR)/{}.log 2>&1 \
	   && echo "pnr: {} done" || { echo "pnr: {} failed"; echo {} >> $(PNR_DIR)/failed.txt; }' || true
	@echo "pnr: verdicts"; \
	cat $(PNR_DIR)/verdicts.txt 2>/dev/null || true; \
	python3 syn/pnr/check_layout.py --table $(PNR_DIR)/summary.jsonl || true; \
	if [ -s $(PNR_DIR)/failed.txt ]; then echo "pnr: failed: $$(cat $(PNR_DIR)/failed.txt)" >&2; exit 1; fi; \
	echo "pnr: every unit passed"

pnr-unit:
	$(if $(pnr_top_$(PNR_UNIT)),,$(error PNR_UNIT must name a unit with a pnr_top_ entry, such as one of $(PNR_UNITS)))
	@echo "pnr: $(PNR_UNIT) ($(pnr_top_$(PNR_UNIT)) $(pnr_params_$(PNR_UNIT)))"
	@rm -rf $(PNR_DIR)/$(PNR_UNIT) $(PNR_DIR)/flow/*/asap7/$(PNR_UNIT)
	@mkdir -p $(PNR_DIR)/$(PNR_UNIT)/equiv/in
	@printf 'rtl/gj_pkg.sv\n-f rtl/common/common.f\n-f %s\n' $(pnr_files_$(PNR_UNIT)) > $(PNR_DIR)/$(PNR_UNIT)/files.f
	@echo "pnr: synthesis of $(PNR_UNIT)"
	$(call pnr_synth_cmd,$(pnr_top_$(PNR_UNIT)),$(PNR_DIR)/$(PNR_UNIT)/files.f,syn/pnr/gj_pnr.sdc,$(PNR_DIR)/$(PNR_UNIT)/synth,$(pnr_params_$(PNR_UNIT)),$(PNR_DIR)/$(PNR_UNIT)/equiv/in/st) > $(PNR_DIR)/$(PNR_UNIT)/synth.log
	@cat $(PNR_DIR)/$(PNR_UNIT)/synth/$(pnr_top_$(PNR_UNIT)).area.rpt $(PNR_DIR)/$(PNR_UNIT)/synth/$(pnr_top_$(PNR_UNIT)).slack.rpt
	@echo "pnr: layout of $(PNR_UNIT), log in $(PNR_DIR)/$(PNR_UNIT)/flow.log"
	timeout $(or $(pnr_timeout_$(PNR_UNIT)),$(PNR_TIMEOUT)) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/flow) \
	  GJ_TOP=$(pnr_top_$(PNR_UNIT)) GJ_UNIT=$(PNR_UNIT) GJ_SDC=$(abspath syn/pnr/gj_pnr.sdc) \
	  GJ_NETLIST=$(abspath $(PNR_DIR)/$(PNR_UNIT)/synth/$(pnr_top_$(PNR_UNIT)).v) \
	  $(if $(pnr_utilization_$(PNR_UNIT)),CORE_UTILIZATION=$(pnr_utilization_$(PNR_UNIT))) \
	  NUM_CORES=$(PNR_CORES) $(PNR_FLOW_VARS) finish > $(PNR_DIR)/$(PNR_UNIT)/flow.log 2>&1 || { \
	  echo "$(PNR_UNIT): layout stopped before the end, see $(PNR_DIR)/$(PNR_UNIT)/flow.log" \
	    | tee -a $(PNR_DIR)/verdicts.txt; exit 1; }
	@layout=passed; equivalence=proved; \
	python3 syn/pnr/check_layout.py $(PNR_DIR)/flow $(PNR_UNIT) $(PNR_DIR)/summary.jsonl || layout=failed; \
	$(call pnr_equiv_cmd,$(pnr_top_$(PNR_UNIT)),$(PNR_DIR)/$(PNR_UNIT)/files.f,$(PNR_DIR)/flow/results/asap7/$(PNR_UNIT)/base/6_final.v,$(PNR_DIR)/$(PNR_UNIT)/equiv,$(pnr_params_$(PNR_UNIT))) || equivalence="not proved"; \
	echo "$(PNR_UNIT): layout $$layout, equivalence $$equivalence" | tee -a $(PNR_DIR)/verdicts.txt; \
	[ $$layout = passed ] && [ "$$equivalence" = proved ]

# One top-level test on the synthesized small build, started from unknown values
pnr-gate:
	$(call need,$(SYNTH_TOOLS) $(SIM_TOOLS) timeout)
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to OpenROAD-flow-scripts))
	@mkdir -p $(PNR_DIR)/gate
	@echo "pnr: synthesis of gj_dsp_small, log in $(PNR_DIR)/gate/synth.log"
	$(call synth_cmd,gj_dsp_small,rtl/gj_small.f,syn/gj_dsp.sdc,$(PNR_DIR)/gate/synth) > $(PNR_DIR)/gate/synth.log 2>&1
	$(call gate_sim_cmd,gate_small,$(PNR_DIR)/gate/synth/gj_dsp_small.v,dv/gate/tb_gate.f,tb_gate,$(PNR_DIR)/gate)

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
