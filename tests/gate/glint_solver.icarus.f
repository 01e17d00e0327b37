# Icarus command file of the gate-level bench. The bench takes the cell
# models' time unit, so that their unit delay is 1 ns of the 20 ns clock.
+timescale+1ns/1ps
tests/gate/tb_glint_solver_gate.sv
