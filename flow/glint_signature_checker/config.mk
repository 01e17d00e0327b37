# OpenROAD flow settings for glint_signature_checker on sky130hd, read by the
# stock flow through DESIGN_CONFIG (make pnr BLOCK=glint_signature_checker
# runs it in build/pnr/glint_signature_checker/).
GLINT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export DESIGN_NAME = glint_signature_checker
export PLATFORM    = sky130hd

# The same sources, in the same order, as the simulators and linters read.
export VERILOG_FILES        = $(addprefix $(GLINT_ROOT)/,$(filter %.sv,$(shell cat $(GLINT_ROOT)/rtl/glint_signature_checker.f)))
export VERILOG_INCLUDE_DIRS = $(GLINT_ROOT)/rtl
export VERILOG_DEFINES      = -D SYNTHESIS
export SDC_FILE             = $(GLINT_ROOT)/constraints/glint_signature_checker.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc, abc turns the adders into slow ripple chains on sky130hd.
export SYNTH_ARGS = -noabc

# Sign-off at the slow and the fast corner named in the specification.
SKY130HD_LIB := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
export CORNERS        = slow fast
export SLOW_LIB_FILES = $(SKY130HD_LIB)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(SKY130HD_LIB)/sky130_fd_sc_hd__ff_n40C_1v95.lib

# A fixed floorplan: at the default STORE_BYTES the block is 87 flops and
# about 350 gates, some 4,900 um2 after synthesis, about 40 % of this core
# with room for the resizer's port buffers; a core under about 30 um would
# stop the power grid.
export DIE_AREA      = 0 0 130 130
export CORE_AREA     = 10 10 120 120
export PLACE_DENSITY = 0.6

# The layout shares the build machine with other jobs; four cores are enough
# for a block this size.
export NUM_CORES = 4

# The port buffers get a plain buffer: by default buffer_ports picks a delay
# cell (clkdlybuf4s15_1), which costs up to 1 ns on a port into 50 fF.
export BUFFER_PORTS_ARGS = -buffer_cell sky130_fd_sc_hd__buf_4
