# DESIGN_NAME and SYNTH_NETLIST_FILES come from the command line, and the
# unit's netlist stands in for the flow's own synthesis
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))evr_unit.sdc

# slow and fast corners, single-corner steps at the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
