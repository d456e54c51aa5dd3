# Layout settings of one unit for the stock flow, which tools/pnr.mk runs once a
# unit with PNR_UNIT, PNR_NETLIST and PNR_SDC set
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Every macro shape that the RAM wrappers can pick. A macro has one timing view,
# which both corners read.
PNR_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_128x64 \
              fakeram7_256x34 fakeram7_2048x39 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
              fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The large datapath units get a lower utilization and density, because
# their adder trees and transpose stores are dense in wires. The write arbiter has few
# cells for its ports, so its die is sized by its pins.
PNR_UTILIZATION_jr_axi_wr_arb := 3
PNR_UTILIZATION_jr_recon := 40
PNR_UTILIZATION_jr_rmd := 40
PNR_UTILIZATION_jr_xfm := 40
PNR_DENSITY_jr_recon := 0.50
PNR_DENSITY_jr_rmd := 0.50
PNR_DENSITY_jr_xfm := 0.50
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(PNR_UNIT)),50)
export PLACE_DENSITY = $(or $(PNR_DENSITY_$(PNR_UNIT)),0.60)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2

# Repair aims a little past zero at both corners, so the extracted parasitics of
# the final route still leave positive slack
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 15
export POST_CTS_TCL = $(PNR_LAYOUT_DIR)/post_cts.tcl
export POST_FINAL_REPORT_TCL = $(PNR_LAYOUT_DIR)/check.tcl
