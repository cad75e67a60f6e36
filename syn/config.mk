export PLATFORM    = asap7
export DESIGN_NAME = tul_sched_top

# SOURCES
# make synth and make pnr run this file from a copy two levels below the repository.
TUL_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)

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

export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE          =
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 100000000
export SYNTH_KEEP_MODULES      = $(foreach unit,$(TUL_UNITS),tul_$(unit)$$tul_sched_top.u_$(unit))

# FLOORPLAN
# The 20 macros are placed by the flow's macro placer with the halo above.
export CORE_UTILIZATION = 40

# The reset net is not buffered before placement, so the floorplan's timing repair would work on
# recovery paths that only placement can fix.
export REMOVE_ABC_BUFFERS = 1

export PLACE_DENSITY = 0.55
