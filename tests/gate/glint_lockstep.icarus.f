# Icarus command file of the lockstep comparator's gate-level bench. The
# bench takes the cell models' time unit, so that their unit delay is 1 ns of
# the 20 ns clock. Icarus 13 cannot read the solver's RTL (a struct parameter
# with named members, an unpacked array assigned whole), so the two solvers
# are Yosys's plain-Verilog translation of it, which make gate writes first.
# Icarus cannot run the models' classes either: the vectors come from the
# file that the bench's Verilator run on the RTL wrote.
+timescale+1ns/1ps
build/gate/glint_lockstep/glint_solver_translated.v
tests/gate/glint_lockstep_gate_pkg.sv
tests/gate/glint_lockstep_gate_vectors_icarus.sv
tests/gate/tb_glint_lockstep_gate.sv
