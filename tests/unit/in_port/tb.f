-f rtl/glint_solver.f
tests/common/glint_bench_pkg.sv
tests/unit/in_port/tb_glint_in_port.sv
