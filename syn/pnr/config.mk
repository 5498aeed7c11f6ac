# stock flow settings shared by every unit; the unit and its floorplan come
# from syn/pnr/pnr.mk
export PLATFORM    = asap7
export DESIGN_NAME = $(JV_UNIT)

export VERILOG_FILES        = $(addprefix $(JV_ROOT)/,$(shell grep -v '^+' $(JV_ROOT)/rtl/jv.f))
export VERILOG_INCLUDE_DIRS = $(JV_ROOT)/rtl
export VERILOG_DEFINES      = $(JV_DEFINES)
export SDC_FILE             = $(JV_ROOT)/syn/jv.sdc

# the clock period sits behind a variable in the sdc, where the flow cannot find it
export ABC_CLOCK_PERIOD_IN_PS = 2500

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS  = $(foreach macro,$(JV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(JV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# a unit is sized by its utilization, or by its die and core where its macros
# are placed by hand
export CORE_UTILIZATION  = $(JV_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export DIE_AREA          = $(JV_DIE_AREA)
export CORE_AREA         = $(JV_CORE_AREA)
export PLACE_DENSITY     = $(JV_DENSITY)

export MACRO_PLACEMENT_TCL = $(JV_MACRO_PLACEMENT)
export PLACE_PINS_ARGS     = $(JV_PIN_ARGS)

# hold is repaired with some margin, because routing moves it by a few ps
export HOLD_SLACK_MARGIN = 10

export PRE_FLOORPLAN_TCL     = $(JV_ROOT)/syn/pnr/floorplan.tcl
export POST_FLOORPLAN_TCL    = $(JV_ROOT)/syn/pnr/floorplan.tcl
export POST_FINAL_REPORT_TCL = $(JV_ROOT)/syn/pnr/final.tcl
