-f rtl/glint_signature_checker.f
rtl/glint_pkg.sv
tests/common/glint_bench_pkg.sv
tests/common/glint_tb_pkg.sv
tests/common/glint_code_store.sv
tests/glint_signature_checker/common/glint_signature_bench_pkg.sv
tests/glint_signature_checker/unit/tb_glint_signature_checker.sv
