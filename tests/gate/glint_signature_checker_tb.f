-f rtl/glint_signature_checker.f
tests/common/glint_tb_pkg.sv
tests/glint_signature_checker/common/glint_signature_bench_pkg.sv
tests/gate/glint_signature_gate_pkg.sv
tests/gate/glint_signature_gate_vectors.sv
tests/gate/tb_glint_signature_checker_gate.sv
