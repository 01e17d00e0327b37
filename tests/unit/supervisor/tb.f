-f rtl/glint_solver.f
tests/common/glint_bench_pkg.sv
tests/unit/supervisor/tb_glint_supervisor.sv
