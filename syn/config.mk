# TUL_UNIT picks one unit or gate engine part as the top for make pnr, and is empty for the
# full design of make synth.
TUL_UNIT ?=

export PLATFORM    = asap7
export DESIGN_NAME = $(if $(TUL_UNIT),tul_$(TUL_UNIT),tul_sched_top)

# SOURCES
# make synth runs this file from a copy in build/syn, two levels below the repository, and
# make pnr passes TUL_ROOT.
TUL_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)

# The fakeram7 simulation models are left out, so the macros come from their Liberty views.
export SYNTH_HDL_FRONTEND   = slang
export VERILOG_FILES        = $(addprefix $(TUL_ROOT)/,$(shell grep -v -e '^+' -e '^rtl/macros/' $(TUL_ROOT)/rtl/tul_sched.f))
export VERILOG_INCLUDE_DIRS = $(TUL_ROOT)/rtl
export SDC_FILE             = $(dir $(DESIGN_CONFIG))constraints.sdc

# MACROS
# Every kind that tul_ram_sp can choose is listed, whichever the current array shapes pick.
TUL_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_64x21

export ADDITIONAL_LEFS  = $(foreach macro,$(TUL_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(TUL_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SYNTHESIS
# The seven units keep their own hierarchy so that cells can be counted per unit, and the
# large minimum size flattens everything below them. slang names a module that gets
# parameters after its instance path, hence the long names.
TUL_UNITS = enqueue buffer_mgr gate_engine shaper_bank tx_select preempt_ctrl regfile

# A gate engine part laid out alone gets the parameters that tul_gate_engine passes to it: the
# time base lead of TxLeadCycles plus the engine latency, and the cycles the output stage holds a
# step. They are copied from tul_gate_engine and must follow it.
TUL_PARAMS_gate_timebase = LeadCycles 27
TUL_PARAMS_gate_output   = StepCycles 15

export VERILOG_TOP_PARAMS      = $(TUL_PARAMS_$(TUL_UNIT))
export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE          =
ifeq ($(TUL_UNIT),)
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 100000000
export SYNTH_KEEP_MODULES      = $(foreach unit,$(TUL_UNITS),tul_$(unit)$$tul_sched_top.u_$(unit))
else
export SYNTH_HIERARCHICAL      = 0
endif

# FLOORPLAN
# A unit laid out alone has a pin on every net it shares with the others, and a small unit with
# wide ports is pin-limited at 40%, so its core is made sparser until the edge holds the pins.
TUL_UTILIZATION_preempt_ctrl = 25
TUL_UTILIZATION_tx_select    = 25
TUL_UTILIZATION_enqueue      = 30
TUL_UTILIZATION_gate_output  = 5

export CORE_UTILIZATION = $(or $(TUL_UTILIZATION_$(TUL_UNIT)),40)
export PLACE_DENSITY    = 0.55
