# Silkeborg-DFE layout job

# Job settings come from syn/pnr/run_job.py
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_JOB)
export VERILOG_FILES = $(PNR_SOURCES)
export SDC_FILE = $(PNR_HOME)/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Macros
FAKE_MACROS = $(basename $(notdir $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeram7_*.lef) \
  $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_*.lef)))
FAKE_LIBS = $(foreach macro,$(FAKE_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(FAKE_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef) \
  $(PNR_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(FAKE_LIBS) $(PNR_BLOCK_WC_LIBS)
export ADDITIONAL_GDS = $(PNR_BLOCK_GDS)
# Keep a halo of 4 um around each macro, twice the platform's row halo, so
# that rows of standard cells remain between neighbouring macros. With a 2 um
# halo no row is left, and a clock buffer placed among the coefficient bank's
# macros finds no legal site (DPL-0036).
export MACRO_PLACE_HALO = 4 4
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The slow-corner models of the blocks sit in ADDITIONAL_LIBS, because
# synthesis black-boxes the cells found there.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(FAKE_LIBS) $(PNR_BLOCK_BC_LIBS)

# Constant tables
# The LUT builder's node powers (16,384 bits) and the upconverter's sine and
# cosine tables (4,608 bits) are constant tables that synthesis turns into
# logic, so the limit on inferred memories is raised for those jobs.
ifneq ($(filter $(PNR_JOB),lut_builder cfr_upconvert),)
export SYNTH_MEMORY_MAX_BITS = 16384
endif

# Hierarchical power grid
# A job that is placed as a block in another keeps M6 and M7 free for the
# parent's grid and routing, and a parent connects to the blocks' M5 pins.
ifeq ($(PNR_ROLE),block)
export PDN_TCL = $(FLOW_HOME)/platforms/asap7/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif
ifeq ($(PNR_ROLE),parent)
export PDN_TCL = $(FLOW_HOME)/platforms/asap7/openRoad/pdn/BLOCKS_grid_strategy.tcl
endif

# Floorplan and placement
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(PNR_DENSITY)

# Per-corner summary after the final report
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/summary.tcl

# Port delays from the placed clock
export PRE_CTS_TCL = $(PNR_HOME)/port_latency.tcl

# Repair hold with 20 ps to spare at clock tree synthesis, because the routed
# parasitics later take a few picoseconds from paths that ended just above zero
export HOLD_SLACK_MARGIN = 20
