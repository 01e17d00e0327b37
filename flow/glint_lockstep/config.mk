# OpenROAD flow settings for glint_lockstep on sky130hd, read by the stock
# flow through DESIGN_CONFIG (make pnr BLOCK=glint_lockstep runs it in
# build/pnr/glint_lockstep/). It lays out the default build, DELAY_CYCLES 2.
GLINT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export DESIGN_NAME = glint_lockstep
export PLATFORM    = sky130hd

# The same sources, in the same order, as the simulators and linters read.
export VERILOG_FILES        = $(addprefix $(GLINT_ROOT)/,$(filter %.sv,$(shell cat $(GLINT_ROOT)/rtl/glint_lockstep.f)))
export VERILOG_INCLUDE_DIRS = $(GLINT_ROOT)/rtl
export VERILOG_DEFINES      = -D SYNTHESIS
export SDC_FILE             = $(GLINT_ROOT)/constraints/glint_lockstep.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc, abc turns the adders into slow ripple chains on sky130hd.
export SYNTH_ARGS = -noabc

# The two compare lanes of a group compute the same function of the same
# operands except for the injection, and a flat synthesis shares their gates,
# so that one stuck gate would blind both twins. glint_lockstep_lane carries
# keep_hierarchy, which flatten honours; the flow marks each of the eight lane
# instances again by the module name the slang frontend gives it, and stops
# with "No such module" if one is missing or renamed.
LANE_GROUPS := fail_safe code_bus in_credit out_channel
LANE_NAMES  := a b
export SYNTH_KEEP_MODULES = $(foreach group,$(LANE_GROUPS),$(foreach lane,$(LANE_NAMES),glint_lockstep_lane$$glint_lockstep.u_compare.u_lane_$(group)_$(lane)))

# Sign-off at the slow and the fast corner named in the specification.
SKY130HD_LIB := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
export CORNERS        = slow fast
export SLOW_LIB_FILES = $(SKY130HD_LIB)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(SKY130HD_LIB)/sky130_fd_sc_hd__ff_n40C_1v95.lib

# A fixed floorplan: at the default build the block is 126 flops and about
# 500 cells, some 6,100 um2 after synthesis, near a quarter of this core, with
# 128 pins on its edge; a core under about 30 um would stop the power grid.
export DIE_AREA      = 0 0 180 180
export CORE_AREA     = 10 10 170 170
export PLACE_DENSITY = 0.6

# The layout shares the build machine with other jobs; four cores are enough
# for a block this size.
export NUM_CORES = 4

# The port buffers get a plain buffer: by default buffer_ports picks a delay
# cell (clkdlybuf4s15_1), which costs up to 1 ns on a port into 50 fF.
export BUFFER_PORTS_ARGS = -buffer_cell sky130_fd_sc_hd__buf_4
