export PLATFORM = asap7
export DESIGN_NAME = chl_lsq
export DESIGN_NICKNAME = chl_lsq_reduced

export SDC_FILE = $(dir $(DESIGN_CONFIG))chl_lsq_pnr.sdc

# predictor table macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl

# the rows stop 10 um short of the pin edge, which leaves M5 tracks for the 212 pin escapes of each
# macro before the wires meet the cells
export MACRO_ROWS_HALO_X = 10
export MACRO_ROWS_HALO_Y = 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The L1D-facing outputs must reach their pins within the port budget of the constraints, which has no
# room for a buffer behind the driver of each register, so only the inputs get port buffers.
export BUFFER_PORTS_ARGS = -inputs

# floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.62

# hooks
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))pin_access.tcl
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))time_reset.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_figures.tcl

# router
export DETAILED_ROUTE_END_ITERATION = 64
