# Gwangju-DSP unit layout on ASAP7

# Select the unit
# GJ_TOP, GJ_UNIT, GJ_NETLIST and GJ_SDC come from the pnr target of the Makefile.
export PLATFORM = asap7
export DESIGN_NAME = $(GJ_TOP)
export DESIGN_NICKNAME = $(GJ_UNIT)
export SYNTH_NETLIST_FILES = $(GJ_NETLIST)
export SDC_FILE = $(GJ_SDC)

# Add the RAM macros behind the wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram_512x8.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram_512x8.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Time both corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core
# The units have thousands of port bits, so the die is sized for the pins as much as for the cells.
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Place a pin on every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair with margin
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 20
