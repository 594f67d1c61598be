# Otley-DC layout on ASAP7

# Select the build; both are laid out whole
ODC_BUILD ?= default
ODC_NETLIST ?= $(error ODC_NETLIST must name the synthesized netlist)
ODC_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = odc_top
export DESIGN_NICKNAME = odc_$(ODC_BUILD)

# Take the netlist from synthesis
export SYNTH_NETLIST_FILES = $(ODC_NETLIST)
export SDC_FILE = $(abspath $(ODC_SYN_DIR)odc_layout.sdc)

# Time the slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Four cores, because the layout shares the machine with simulations
export NUM_CORES ?= 4

# Repair hold with 10 ps in hand
# The last hold repair runs on global-route parasitics, and detailed routing
# moved one path of the default build from +1.2 ps to -0.1 ps at BC.
export HOLD_SLACK_MARGIN = 10
