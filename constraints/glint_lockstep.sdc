# glint_lockstep timing constraints: one 50 MHz clock on sky130hd, every port
# constrained against it, latest and earliest, with the budgets of the
# specification's Timing section: the solver's, with the 5 % between a
# flop's output (15 %) and a partner's input (20 %) given to the
# feed-throughs and the credit gate; both solver port groups alike.
set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The code-byte taps are the program stores' outputs, the solvers' code_i:
# each store's access time follows its solver's address flop, so they arrive
# at 60 % of the cycle, as at the solver's code_i. The 8 ns left cover the
# lane's injection and compare XORs and fetch qualifier, the lane OR, the lane
# select and self-test check and the trip OR into the fail-safe, cause,
# failing-bit, release and sequencer flops. A store's byte starts to change
# as soon as its address does, just after the edge: earliest arrival 0.
set_input_delay -max [expr {0.6 * $clk_period}] -clock clk_i \
  [get_ports {primary_code_i[*] shadow_code_i[*]}]

# The code-bus taps and the solvers' channel outputs and fail-safe come from
# the solvers' own output flops on clk_i; 20 % covers their clock-to-output
# and the wire.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {primary_address_i[*] primary_psen_n_i shadow_address_i[*] shadow_psen_n_i}]
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {primary_out_valid_i primary_out_data_i[*] primary_fail_safe_i}]
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {shadow_in_credit_i shadow_out_valid_i shadow_out_data_i[*] shadow_fail_safe_i}]
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i [get_ports selftest_req_i]

# The chained inputs: the primary's credit passes through one gate to
# in_credit_o, and the system's in_valid_i, in_data_i, out_credit_i and the
# rst_ni release pass as wires to the primary (and at DELAY_CYCLES 0 to the
# shadow), which expects them at 20 %. They arrive at 15 %, the output time of
# the partner's flop (the solver's and every block's of the project), so the
# gate or wire gets the 5 % between, 1 ns.
set_input_delay -max [expr {0.15 * $clk_period}] -clock clk_i \
  [get_ports {primary_in_credit_i in_valid_i in_data_i[*] out_credit_i rst_ni}]

# Any input may change just after the edge: a partner's flop, or a store
# whose byte follows its address. rst_ni asserts asynchronously, but the
# integrator's synchronizer releases it on clk_i, so its release is timed
# (recovery and removal at every flop) like any other input.
set_input_delay -min 0.0 -clock clk_i [all_inputs -no_clocks]

# The feed-throughs and the credit gate meet the 20 % that the solvers' and
# the sender's inputs assume. Every other output comes from a flop and is
# valid at 15 %, like the solver's. The partners time their own hold with an
# earliest arrival of 0, so an output must only not change before the edge.
set_output_delay -max [expr {0.85 * $clk_period}] -clock clk_i [all_outputs]
set_output_delay -max [expr {0.8 * $clk_period}] -clock clk_i \
  [get_ports {in_credit_o primary_rst_no primary_in_valid_o primary_in_data_o[*] primary_out_credit_o
              shadow_rst_no shadow_in_valid_o shadow_in_data_o[*] shadow_out_credit_o}]
set_output_delay -min 0.0 -clock clk_i [all_outputs]

# The block does not know what drives its inputs; a small standard buffer
# stands for the solvers' and the partners' output stages and the program
# stores', so the input paths are timed with a real transition instead of an
# ideal edge. clk_i is left out: the integrator's clock tree drives it, and
# the clock is propagated from this pin on.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]

# Each output drives the wire to its partner or solver and a few gate inputs
# there; 50 fF stands for both, so the output paths are timed and buffered
# for a real net.
set_load 0.05 [all_outputs]
