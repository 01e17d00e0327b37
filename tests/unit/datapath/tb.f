-f rtl/glint_solver.f
tests/common/glint_bench_pkg.sv
tests/unit/datapath/tb_glint_ref_decode_pkg.sv
tests/unit/datapath/tb_glint_datapath.sv
