# TUL_PART names the top of one layout of make pnr (a unit or a gate engine part, without the
# tul_ prefix). make synth leaves it empty and takes the whole block.
TUL_PART ?=

export PLATFORM    = asap7
export DESIGN_NAME = $(if $(TUL_PART),tul_$(TUL_PART),tul_sched_top)

# SOURCES
# make synth and make pnr pass TUL_ROOT, the repository.
$(if $(TUL_ROOT),,$(error TUL_ROOT is not set))

# The fakeram7 simulation models are left out, so the macros come from their Liberty views.
export SYNTH_HDL_FRONTEND   = slang
export VERILOG_FILES        = $(addprefix $(TUL_ROOT)/,$(shell grep -v -e '^+' -e '^rtl/macros/' $(TUL_ROOT)/rtl/tul_sched.f))
export VERILOG_INCLUDE_DIRS = $(TUL_ROOT)/rtl
export SDC_FILE             = $(dir $(DESIGN_CONFIG))constraints.sdc

# MACROS
# Every kind that tul_ram_sp and tul_ram_2p can choose is listed, whichever the current array
# shapes pick.
TUL_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_64x21 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(TUL_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(TUL_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
# The buffer manager's data RAMs stand 16 um apart, because with 2 um the buffers that global
# routing adds for slew could not be legalized in the channels between them.
TUL_MACRO_HALO_buffer_mgr = 8 8
export MACRO_PLACE_HALO   = $(or $(TUL_MACRO_HALO_$(TUL_PART)),2 2)

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SYNTHESIS
# For the whole block the seven units keep their own hierarchy so that cells can be counted per
# unit, and the large minimum size flattens everything below them. slang names a module that
# gets parameters after its instance path, hence the long names. A layout part is flattened.
TUL_UNITS = enqueue buffer_mgr gate_engine shaper_bank tx_select preempt_ctrl regfile

export SYNTH_ARGS     = -noabc
export ADDER_MAP_FILE =
ifeq ($(TUL_PART),)
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 100000000
export SYNTH_KEEP_MODULES      = $(foreach unit,$(TUL_UNITS),tul_$(unit)$$tul_sched_top.u_$(unit))
else
export SYNTH_HIERARCHICAL      = 0
endif

# FLOORPLAN
# A part laid out alone has a pin on every net it shares with the others. A part with wide ports
# and little logic is pin-limited at 40%, so its core is made sparser until the edge holds its
# pins. The reset synchronizer holds two flops, and its core is sized directly.
TUL_UTILIZATION_preempt_ctrl   = 25
TUL_UTILIZATION_tx_select      = 25
TUL_UTILIZATION_enqueue        = 30
TUL_UTILIZATION_gate_output    = 15
TUL_UTILIZATION_gate_modreduce = 20

ifeq ($(TUL_PART),reset_sync)
export DIE_AREA  = 0 0 20 20
export CORE_AREA = 2 2 18 18
else
export CORE_UTILIZATION = $(or $(TUL_UTILIZATION_$(TUL_PART)),40)
endif

# CLOCK TREE
export PRE_CTS_TCL          = $(TUL_ROOT)/syn/clock_tree_stage.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TUL_ROOT)/syn/clock_tree_stage.tcl

# The reset net is not buffered before placement, so the floorplan's timing repair would work on
# recovery paths that only placement can fix.
export REMOVE_ABC_BUFFERS = 1

export PLACE_DENSITY = 0.55

# PINS
# The macro placer lines the buffer manager's data RAMs along the bottom edge, and pins left in the
# few microns between them crowd their buffers out of legal sites, so that edge carries no pins.
TUL_PLACE_PINS_ARGS_buffer_mgr = -exclude bottom:*
export PLACE_PINS_ARGS = $(TUL_PLACE_PINS_ARGS_$(TUL_PART))
