# glint_vital_driver timing constraints: one 50 MHz clock on sky130hd, every
# port constrained against it, latest and earliest, with the budgets of the
# specification's Timing section; readback_i and master_readback_i are asynchronous and are resolved
# by the synchronizer.
set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The command channel and healthy_i are launched by the sender's flops on
# clk_i (healthy_i through the integrator's inverter of fail_safe_o); 20 %
# covers their clock-to-output and the wire, leaving 16 ns for the credit
# compare, the global stop and the run term into the drive flops.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {cmd_valid_i cmd_data_i[*] healthy_i}]

# rst_ni asserts asynchronously, but the integrator's synchronizer releases it
# on clk_i, so its deassertion is timed (recovery and removal at every flop)
# as an input launched by that synchronizer's flop, with the same 20 %.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i [get_ports rst_ni]

# A partner's flop may change just after the edge, so the earliest arrival of
# these inputs is 0.
set_input_delay -min 0.0 -clock clk_i [get_ports {cmd_valid_i cmd_data_i[*] healthy_i rst_ni}]

# readback_i and master_readback_i come from the field with no relation to
# clk_i: any arrival is legal, and metastability at the first synchronizer
# stage (the port's only loads) is resolved by the second stage, not by
# timing. So there is no setup or hold relation to clk_i: the zero input
# delay only gives the path a start, the hold check is removed, and the setup
# check is replaced by a bound of one period on the wire from the pin to the
# first stage, which keeps a long route from going unnoticed and leaves no
# endpoint unconstrained. Each bit is checked alone, so no skew bound between
# bits is needed. The path from the first stage to the second stays timed, so
# the second stage gets a full cycle of resolution time.
set readback_ports [get_ports {readback_i[*] master_readback_i}]
set_input_delay 0.0 -clock clk_i $readback_ports
set_max_delay $clk_period -ignore_clock_latency -from $readback_ports
set_false_path -hold -from $readback_ports

# Every output comes from a flop and is valid 15 % after the edge, the
# project's output time for a flop (the solver's specification, section
# "Timing"): cmd_credit_o may feed the lockstep comparator's out_credit_i,
# which passes it on as a wire and so expects it at 15 %. The partners time
# their own hold with an earliest arrival of 0, so an output must only not
# change before the edge.
set_output_delay -max [expr {0.85 * $clk_period}] -clock clk_i [all_outputs]
set_output_delay -min 0.0 -clock clk_i [all_outputs]

# The block does not know what drives its inputs; a small standard buffer
# stands for the partners' output stage and the field interface's, so the
# input paths are timed with a real transition instead of an ideal edge.
# clk_i is left out: the integrator's clock tree drives it, and the clock is
# propagated from this pin on.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]

# Each output drives the wire to its partner or the field interface and a few
# gate inputs there; 50 fF stands for both, so the output paths are timed and
# buffered for a real net.
set_load 0.05 [all_outputs]
