# OpenROAD flow settings for gj_dsp on ASAP7

export DESIGN_NAME = gj_dsp
export DESIGN_NICKNAME = gj_dsp
export PLATFORM = asap7

export REPO_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export SDC_FILE = $(REPO_ROOT)/syn/gj_dsp.sdc

# RAM macros
MACRO_DIR = $(PLATFORM_DIR)
export ADDITIONAL_LEFS = \
  $(MACRO_DIR)/lef/fakeram7_256x256.lef \
  $(MACRO_DIR)/lef/fakeram_512x8.lef \
  $(MACRO_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = \
  $(MACRO_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(MACRO_DIR)/lib/NLDM/fakeram_512x8.lib \
  $(MACRO_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
