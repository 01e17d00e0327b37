# OpenROAD flow settings for glint_event_recorder on sky130hd, read by the
# stock flow through DESIGN_CONFIG (make pnr BLOCK=glint_event_recorder runs
# it in build/pnr/glint_event_recorder/). It lays out the default build: a
# 256 x 64 event buffer in two sram_1rw1r_32_256_8_sky130 macros of the kit.
GLINT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export DESIGN_NAME = glint_event_recorder
export PLATFORM    = sky130hd

# The same sources, in the same order, as the simulators and linters read
# (the macro's port declaration among them, which the flow replaces by the
# macro's Liberty view).
export VERILOG_FILES        = $(addprefix $(GLINT_ROOT)/,$(filter %.sv,$(shell cat $(GLINT_ROOT)/rtl/glint_event_recorder.f)))
export VERILOG_INCLUDE_DIRS = $(GLINT_ROOT)/rtl
export VERILOG_DEFINES      = -D SYNTHESIS
export SDC_FILE             = $(GLINT_ROOT)/constraints/glint_event_recorder.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc, abc turns the adders into slow ripple chains on sky130hd.
export SYNTH_ARGS = -noabc

# The SRAM macro, used where the kit keeps it, with two views adapted in
# this work folder (never in the repository) the first time the flow reads
# this file: its LEF names the metal layers m1 to m4 where the technology LEF
# has met1 to met4, so the flow reads a copy with the layers renamed; its
# Liberty files limit the address and mask inputs to a 40 ps transition (the
# end of their characterized range), which no driver meets, so the flow reads
# copies without that pin limit (the library's default of 0.5 ns applies; the
# setup and hold tables of those pins are flat).
SRAM_NAME    := sram_1rw1r_32_256_8_sky130
SRAM_KIT     := $(PDK_ROOT)/sky130A/libs.ref/sky130_sram_macros
SRAM_LEF     := $(CURDIR)/$(SRAM_NAME).met.lef
SRAM_CORNERS := TT_1p8V_25C SS_1p8V_25C FF_1p8V_25C
sram_lib = $(CURDIR)/$(SRAM_NAME)_$(1).lib
$(shell test -s $(SRAM_LEF) || sed -E 's/^( *LAYER +)m([1-4]) ;/\1met\2 ;/' $(SRAM_KIT)/lef/$(SRAM_NAME).lef >$(SRAM_LEF))
$(foreach corner,$(SRAM_CORNERS),$(shell test -s $(call sram_lib,$(corner)) || \
  sed '/^ *max_transition *: *0\.04;/d' $(SRAM_KIT)/lib/$(SRAM_NAME)_$(corner).lib >$(call sram_lib,$(corner))))
export ADDITIONAL_LEFS = $(SRAM_LEF)
export ADDITIONAL_GDS  = $(SRAM_KIT)/gds/$(SRAM_NAME).gds
# Synthesis maps to the platform's typical cells and takes the macro's
# typical view as a black box.
export ADDITIONAL_LIBS = $(call sram_lib,TT_1p8V_25C)

# Sign-off at the slow and the fast corner named in the specification. The
# macro has no Liberty file at the cells' corners (ss 100 C 1.60 V, ff -40 C
# 1.95 V): the kit's SS and FF files are both at 1.8 V and 25 C.
SKY130HD_LIB := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
export CORNERS        = slow fast
export SLOW_LIB_FILES = $(SKY130HD_LIB)/sky130_fd_sc_hd__ss_100C_1v60.lib $(call sram_lib,SS_1p8V_25C)
export FAST_LIB_FILES = $(SKY130HD_LIB)/sky130_fd_sc_hd__ff_n40C_1v95.lib $(call sram_lib,FF_1p8V_25C)

# A fixed floorplan: the two macros of 376 x 446 um side by side in the
# upper part of the core (macro_place.tcl, which moves them there after the
# flow's macro placer), with a strip of 200 um below them
# for the rest: at the default build some 650 flops and 2,600 cells, about
# 28,000 um2 after synthesis, with 90 pins on the die's edge.
export DIE_AREA             = 0 0 1000 720
export CORE_AREA            = 10 10 990 710
# The cells take a small part of the rows and gather where the macros' pins
# are: between the macros and above them. At 0.5, with the macros 63 um
# apart, the global router overflowed between them; with the macros further
# apart (macro_place.tcl) the cells are also spread wider.
export PLACE_DENSITY        = 0.4
export POST_MACRO_PLACE_TCL = $(GLINT_ROOT)/flow/glint_event_recorder/macro_place.tcl
# The keep-out around each macro, x and y in um, where the rows are cut
# (tapcell.tcl; the platform's own tap script cuts them 2 um from the macro):
# 12 um beside the sides holds the supply stripes and stubs of sram_power.tcl
# (up to 11.5 um out) and the met3 escapes of the side pins, 10 um above and
# below the escapes of the met4 pins on those edges.
export MACRO_PLACE_HALO     = 12 10
export TAPCELL_TCL          = $(GLINT_ROOT)/flow/glint_event_recorder/tapcell.tcl

# The outputs are due 15 % of the period after the edge (3 ns), and the clock
# tree over this die takes up to 1.8 ns of that at the slow corner. The
# flow's timing repair stops at zero slack, and a routed layout came out only
# +0.06 ns (setup, slow corner) and +0.006 ns (hold, fast corner) above it, so
# the repair aims 50 ps beyond zero, for what the routed wires add.
export SETUP_SLACK_MARGIN = 0.05
export HOLD_SLACK_MARGIN  = 0.05

# The platform's power grid with the macros' supply pins (vdd, gnd) joined;
# the macros are fed from their sides after the grid is built.
export PDN_TCL      = $(GLINT_ROOT)/flow/glint_event_recorder/pdn.tcl
export POST_PDN_TCL = $(GLINT_ROOT)/flow/glint_event_recorder/sram_power.tcl

# The layout shares the build machine with other jobs; four cores are enough
# for a block this size.
export NUM_CORES = 4
