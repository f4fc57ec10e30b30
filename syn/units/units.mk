# Synthesis of one unit with its own constraints
#   make -f syn/units/units.mk UNIT=fetch
#   make -f syn/units/units.mk UNIT=issue
#   make -f syn/units/units.mk UNIT=lsu
#   make -f syn/units/units.mk UNIT=vmac
#   make -f syn/units/units.mk UNIT=vrf
#   make -f syn/units/units.mk UNIT=valu
#   make -f syn/units/units.mk UNIT=ctrl
#   make -f syn/units/units.mk UNIT=scalar
#   make -f syn/units/units.mk UNIT=agu
#   make -f syn/units/units.mk UNIT=dma
#   make -f syn/units/units.mk UNIT=host

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
UNIT ?= fetch

include tools/tools.mk

top_fetch := gj_fetch
top_issue := gj_issue_unit
top_lsu := gj_lsu
top_vmac := gj_vmac
top_vrf := gj_vrf
top_valu := gj_valu
top_ctrl := gj_ctrl
top_scalar := gj_scalar
top_agu := gj_agu
top_dma := gj_dma
top_host := gj_host
TOP := $(top_$(UNIT))
OUT := $(BUILD)/units/$(UNIT)

.PHONY: synth-unit

synth-unit:
	$(if $(TOP),,$(error UNIT must be fetch, issue, lsu, vmac, vrf, valu, ctrl, scalar, agu, dma or host))
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point to OpenROAD-flow-scripts for the ASAP7 libraries))
	@mkdir -p $(OUT)
	@echo "synthesize $(TOP) into $(OUT)"
	$(call synth_cmd,$(TOP),syn/units/$(UNIT).f,syn/units/$(UNIT).sdc,$(OUT)) > $(OUT)/$(TOP).log
	@cat $(OUT)/$(TOP).area.rpt $(OUT)/$(TOP).slack.rpt
