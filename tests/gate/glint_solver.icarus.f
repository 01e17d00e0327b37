# Icarus command file of the gate-level bench. The bench takes the cell
# models' time unit, so that their unit delay is 1 ns of the 20 ns clock.
# Icarus cannot run the reference model's classes: the vectors come from the
# file that the bench's Verilator run on the RTL wrote.
+timescale+1ns/1ps
tests/gate/glint_gate_pkg.sv
tests/gate/icarus/glint_gate_vectors.sv
tests/gate/tb_glint_solver_gate.sv
