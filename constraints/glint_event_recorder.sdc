# glint_event_recorder timing constraints: one 50 MHz clock on sky130hd, every
# port constrained against it, latest and earliest, with the budgets of the
# specification's Timing section, which are the solver's.
set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The tapped channel's wires and the freeze (a fail-safe flop) are launched
# by flops on clk_i; the recorder is one more load on each. 20 % covers their
# clock-to-output and the wire, leaving the shadow compare and the collision
# queue's accept logic 60 % of the period.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {ch_valid_i ch_data_i[*] ch_credit_i freeze_i}]

# The APB master launches from its own flops on clk_i, with the same 20 %;
# the setup cycle's decode, the pop and the RAM's next read address (to the
# macro's setup) and the register writes take the rest.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {psel_i penable_i pwrite_i paddr_i[*] pwdata_i[*]}]

# rst_ni asserts asynchronously, but the integrator's synchronizer releases it
# on clk_i, so its deassertion is timed (recovery and removal at every flop)
# as an input launched by that synchronizer's flop, with the same 20 %.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i [get_ports rst_ni]

# Any input may change just after the edge, when its partner's flop does, so
# every input's earliest arrival is 0.
set_input_delay -min 0.0 -clock clk_i [all_inputs -no_clocks]

# Every output comes from a flop and is valid 15 % after the edge, the
# project's output time for a flop (the solver's specification, section
# "Timing"), which meets the APB master's or the interrupt receiver's 20 %.
# The partners time their own hold with an earliest arrival of 0, so an
# output must only not change before the edge.
set_output_delay -max [expr {0.85 * $clk_period}] -clock clk_i [all_outputs]
set_output_delay -min 0.0 -clock clk_i [all_outputs]

# The block does not know what drives its inputs; a small standard buffer
# stands for the partners' output stage, so the input paths are timed with a
# real transition instead of an ideal edge. clk_i is left out: the
# integrator's clock tree drives it, and the clock is propagated from this pin
# on (to the flops and to both clock pins of each SRAM macro).
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]

# Each output drives the wire to its partner and a few gate inputs there; 50 fF
# stands for both, so the output paths are timed and buffered for a real net.
set_load 0.05 [all_outputs]
