-f rtl/glint_lockstep.f
rtl/glint_pkg.sv
tests/common/glint_bench_pkg.sv
tests/glint_lockstep/glint_lockstep_model_pkg.sv
tests/glint_lockstep/glint_lockstep_monitor.sv
tests/glint_lockstep/glint_lockstep_harness.sv
tests/glint_lockstep/unit/tb_glint_lockstep.sv
