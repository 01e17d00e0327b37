# glint_lockstep timing constraints: one 50 MHz clock on sky130hd, every port
# constrained against it with the budgets of the specification's Timing
# section, which are the solver's; both solver port groups alike.
set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The code-byte taps are the program stores' outputs, the solvers' code_i:
# each store's access time follows its solver's address flop, so they arrive
# at 60 % of the cycle, as at the solver's code_i. The 8 ns left cover the
# lane's injection and compare XORs and fetch qualifier, the lane OR, the lane
# select and self-test check and the trip OR into the fail-safe, cause,
# failing-bit, release and sequencer flops.
set_input_delay [expr {0.6 * $clk_period}] -clock clk_i \
  [get_ports {primary_code_i[*] shadow_code_i[*]}]

# The code-bus taps and the solvers' channel outputs and fail-safe come from
# the solvers' own output flops on clk_i; 20 % covers their clock-to-output
# and the wire. primary_in_credit_i also feeds in_credit_o through one gate.
set_input_delay [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {primary_address_i[*] primary_psen_n_i shadow_address_i[*] shadow_psen_n_i}]
set_input_delay [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {primary_in_credit_i primary_out_valid_i primary_out_data_i[*] primary_fail_safe_i}]
set_input_delay [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {shadow_in_credit_i shadow_out_valid_i shadow_out_data_i[*] shadow_fail_safe_i}]

# The system's inputs are launched by the partners' flops on clk_i, with the
# same 20 %. in_valid_i, in_data_i and out_credit_i also pass to the primary
# as wires: with the output budget below, such a feed-through gets the 12 ns
# between the two budgets, which a wire or a buffer meets with margin.
set_input_delay [expr {0.2 * $clk_period}] -clock clk_i \
  [get_ports {in_valid_i in_data_i[*] out_credit_i selftest_req_i}]

# rst_ni asserts asynchronously, but the integrator's synchronizer releases it
# on clk_i, so its deassertion is timed (recovery and removal at every flop)
# as an input launched by that synchronizer's flop, with the same 20 %. The
# same budget times the wire to primary_rst_no and the asynchronous clear of
# the shadow's release chain through to shadow_rst_no.
set_input_delay [expr {0.2 * $clk_period}] -clock clk_i [get_ports rst_ni]

# 20 % covers the wire to the partner and its setup. Most outputs come from
# flops; the feed-throughs, the in_credit_o gate and the asynchronous clear
# of shadow_rst_no are timed from their input ports by the budgets above, so
# no port-to-port path is left unconstrained and no exception is needed.
set_output_delay [expr {0.2 * $clk_period}] -clock clk_i [all_outputs]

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
