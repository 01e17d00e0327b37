-f rtl/glint_solver.f
tests/common/glint_bench_pkg.sv
tests/unit/out_port/tb_glint_out_port.sv
