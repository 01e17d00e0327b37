+incdir+rtl
rtl/glint_lockstep_pkg.sv
rtl/glint_lockstep_delay.sv
rtl/glint_lockstep_in_delay.sv
rtl/glint_lockstep_lane.sv
rtl/glint_lockstep_compare.sv
rtl/glint_lockstep_control.sv
rtl/glint_lockstep_selftest.sv
rtl/glint_lockstep.sv
