# Icarus command file of the link monitor's gate-level bench. The bench takes
# the cell models' time unit, so that their unit delay is 1 ns of the 20 ns
# clock. Icarus cannot run the monitor's cycle model (a class): the vectors
# come from the file that the bench's Verilator run on the RTL wrote.
+timescale+1ns/1ps
tests/gate/glint_link_gate_pkg.sv
tests/gate/glint_link_gate_vectors_icarus.sv
tests/gate/tb_glint_link_monitor_gate.sv
