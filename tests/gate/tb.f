tests/gate/tb_glint_gate.sv
