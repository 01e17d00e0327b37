# glint_signature_checker timing constraints: one 50 MHz clock on sky130hd,
# every port constrained against it, latest and earliest, with the budgets of
# the specification's Timing section, which splits the solver's 60 %
# code-fetch budget along the chain solver, checker, store, checker, solver.
set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The solver's address_o and psen_n_o are flops, valid 15 % after the edge
# (the solver's specification, section "Timing"): step 1 of the code-bus
# chain.
set_input_delay -max [expr {0.15 * $clk_period}] -clock clk_i \
  [get_ports {solver_address_i[*] solver_psen_n_i}]

# The store's address and psen_n must be at its pins 25 % into the cycle, so
# that the mux from the solver gets 10 % (step 2) and the store its access
# time from there; the checker's own read flops reach the store by the same
# time through the same mux.
set_output_delay -max [expr {0.75 * $clk_period}] -clock clk_i \
  [get_ports {store_address_o[*] store_psen_n_o}]

# The asynchronous store's byte arrives 55 % into the cycle: 30 % for the
# wires and its access time (step 3). From the pin it takes the byte mux and
# the unrolled CRC step into the register in the remaining 45 %.
set_input_delay -max [expr {0.55 * $clk_period}] -clock clk_i [get_ports {store_code_i[*]}]

# The byte must reach the solver's code_i by 60 % of the cycle, the solver's
# own input delay, which leaves its 40 % after code_i untouched: the
# feed-through (input and output buffer, no gate) gets 5 % (step 4).
set_output_delay -max [expr {0.4 * $clk_period}] -clock clk_i [get_ports {solver_code_o[*]}]

# The expected signature is a static strap or fuse value; it is timed as a
# synchronous input with the usual 20 % so that no endpoint is unconstrained
# and a strap driven by a flop on clk_i works too.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i [get_ports {expected_signature_i[*]}]

# rst_ni asserts asynchronously, but the integrator's synchronizer releases it
# on clk_i, so its deassertion is timed (recovery and removal at every flop)
# as an input launched by that synchronizer's flop, with the same 20 %.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i [get_ports rst_ni]

# Any input may change just after the edge: the solver's and the partners'
# flops, and the store's byte as soon as its address changes (the address
# flop's minimum clock-to-output plus the store's output hold, taken as 0
# since the store states no figure). So every input's earliest arrival is 0.
set_input_delay -min 0.0 -clock clk_i [all_inputs -no_clocks]

# solver_rst_no and the status outputs come from flops and are valid 15 %
# after the edge, the project's output time for a flop, which meets the
# solver's rst_ni and the status partners' 20 %.
set_output_delay -max [expr {0.85 * $clk_period}] -clock clk_i \
  [get_ports {solver_rst_no done_o pass_o fail_safe_o cause_o[*] signature_o[*]}]

# The partners, the store and the solver time their own hold with an
# earliest arrival of 0, so an output must only not change before the edge.
set_output_delay -min 0.0 -clock clk_i [all_outputs]

# The block does not know what drives its inputs; a small standard buffer
# stands for the solver's, the store's and the strap's output stage, so the
# input paths are timed with a real transition instead of an ideal edge.
# clk_i is left out: the integrator's clock tree drives it, and the clock is
# propagated from this pin on.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]

# Each output drives the wire to the solver, the store or a status partner and
# a few gate inputs there; 50 fF stands for both, so the output paths are
# timed and buffered for a real net.
set_load 0.05 [all_outputs]
