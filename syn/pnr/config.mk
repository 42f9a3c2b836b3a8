# ASAP7 layout of the block or of one unit

# PNR_TOP, PNR_NETLIST, PNR_SDC, PNR_MACROS and PNR_SCRIPTS come from the Makefile
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

# Synthesis is ours, so the flow starts from its netlist
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Memory macros (the TLB's page ways, the controller's data buffer)
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
# Each macro has a single typical Liberty, so both corners take it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform's list without ICG*, because the netlist holds clock gates.
# The platform file sets this variable after ours, hence the override.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# Pins on two layers each way, because the smaller units have more port bits
# than one layer's tracks around their core
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Sign-off figures per corner, written after the final report
export POST_FINAL_REPORT_TCL = $(PNR_SCRIPTS)/signoff.tcl

# Hold repair beyond the resizer's default buffer limit
export POST_CTS_TCL = $(PNR_SCRIPTS)/hold_repair.tcl
