-f rtl/glint_solver.f
tests/common/glint_bench_pkg.sv
tests/unit/datapath/tb_glint_ref_decode_pkg.sv
tests/unit/fetch_ctrl/tb_glint_fetch_ctrl.sv
tests/common/glint_decode_coverage.sv
