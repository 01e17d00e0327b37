# Equivalence of the comparator with the fault of this row of
# tests/mutants/glint_lockstep.tsv (rtl/, in the mutant's copy) and without it
# (gold/, the copy's unmutated sources), as Yosys reads it for synthesis, at
# the default DELAY_CYCLES. The runner starts eqy in the copy.
[gold]
read_slang +incdir+gold gold/glint_lockstep_pkg.sv gold/glint_lockstep_delay.sv gold/glint_lockstep_in_delay.sv gold/glint_lockstep_lane.sv gold/glint_lockstep_compare.sv gold/glint_lockstep_control.sv gold/glint_lockstep_selftest.sv gold/glint_lockstep.sv --top glint_lockstep -G DELAY_CYCLES=2
prep -flatten -top glint_lockstep
async2sync

[gate]
read_slang -f rtl/glint_lockstep.f --top glint_lockstep -G DELAY_CYCLES=2
prep -flatten -top glint_lockstep
async2sync

# One partition per kept module (the lanes keep their hierarchy), each
# proved by SAT induction.
[partition *]
merge *

[strategy sat]
use sat
depth 5
