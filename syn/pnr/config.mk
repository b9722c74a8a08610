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
export ADDITIONAL_LEFS = $(foreach macro,$(FAKE_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FAKE_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(PNR_DENSITY)

# Per-corner summary after the final report
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/summary.tcl
