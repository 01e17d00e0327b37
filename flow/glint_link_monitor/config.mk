# OpenROAD flow settings for glint_link_monitor on sky130hd, read by the stock
# flow through DESIGN_CONFIG (make pnr BLOCK=glint_link_monitor runs it in
# build/pnr/glint_link_monitor/). It lays out the default build.
GLINT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export DESIGN_NAME = glint_link_monitor
export PLATFORM    = sky130hd

# The same sources, in the same order, as the simulators and linters read.
export VERILOG_FILES        = $(addprefix $(GLINT_ROOT)/,$(filter %.sv,$(shell cat $(GLINT_ROOT)/rtl/glint_link_monitor.f)))
export VERILOG_INCLUDE_DIRS = $(GLINT_ROOT)/rtl
export VERILOG_DEFINES      = -D SYNTHESIS
export SDC_FILE             = $(GLINT_ROOT)/constraints/glint_link_monitor.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc, abc turns the adders into slow ripple chains on sky130hd.
export SYNTH_ARGS = -noabc

# Sign-off at the slow and the fast corner named in the specification.
SKY130HD_LIB := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
export CORNERS        = slow fast
export SLOW_LIB_FILES = $(SKY130HD_LIB)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(SKY130HD_LIB)/sky130_fd_sc_hd__ff_n40C_1v95.lib

# A fixed floorplan: at the default build the block is 369 flops and about
# 1,800 cells, some 18,400 um2 after synthesis (half of it flops: the
# counters, the capture and the credit stamps), about a third of this core
# with room for the resizer's buffers, and 90 pins on its edge; a core under
# about 30 um would stop the power grid.
export DIE_AREA      = 0 0 250 250
export CORE_AREA     = 10 10 240 240
export PLACE_DENSITY = 0.6

# The layout shares the build machine with other jobs; four cores are enough
# for a block this size.
export NUM_CORES = 4
