# glint_solver timing constraints: one 50 MHz clock on sky130hd, every port
# constrained against it, latest and earliest, with the budgets, drive and
# load of the specification's Timing section.
set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The program store is asynchronous: its access time lies between the
# address_o flop (out by 15 %, below) and the capture of code_i, which it
# reaches by 60 % of the cycle, leaving the fetch register and the early
# branch target path (one 8-bit add and a 2:1 mux into the fetch PC) the other
# 40 %. Its byte starts to change as soon as address_o changes, just after
# the edge that captures code_i, so its earliest arrival is 0: the minimum
# clock-to-output of the address flop plus the store's output hold, taken as
# 0 since the store states no figure.
set_input_delay -max [expr {0.6 * $clk_period}] -clock clk_i [get_ports code_i]
set_input_delay -min 0.0 -clock clk_i [get_ports code_i]

# The channel partners launch from their own flops on clk_i; 20 % covers their
# clock-to-output and the wire, leaving the rest for the trip and write-enable
# logic behind these inputs. A partner's flop may change just after the edge,
# so the earliest arrival is 0.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {in_valid_i in_data_i[*] out_credit_i}]
set_input_delay -min 0.0 -clock clk_i [get_ports {in_valid_i in_data_i[*] out_credit_i}]

# rst_ni asserts asynchronously, but the integrator's synchronizer releases it
# on clk_i, so its deassertion is timed (recovery and removal at every flop)
# as an input launched by that synchronizer's flop, with the same budgets.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i [get_ports rst_ni]
set_input_delay -min 0.0 -clock clk_i [get_ports rst_ni]

# Every output comes from a flop and is valid 15 % after the edge: a
# partner's input assumes 20 %, and the 5 % between is the room for one wire
# or gate that the lockstep comparator and the signature checker put in the
# chain (their specifications split it). address_o at 15 % also starts the
# store's access time. The partners time their own hold with an earliest
# arrival of 0, so an output must only not change before the edge.
set_output_delay -max [expr {0.85 * $clk_period}] -clock clk_i [all_outputs]
set_output_delay -min 0.0 -clock clk_i [all_outputs]

# The block does not know what drives its inputs; a small standard buffer
# stands for the partners' output stage and the program store's, so the input
# paths are timed with a real transition instead of an ideal edge. clk_i is
# left out: the integrator's clock tree drives it, and the clock is propagated
# from this pin on.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]

# Each output drives the wire to its partner and a few gate inputs there; 50 fF
# stands for both, so the output paths are timed and buffered for a real net.
set_load 0.05 [all_outputs]
