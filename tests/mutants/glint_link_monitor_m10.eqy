# Equivalence of the link monitor with the fault of this row of
# tests/mutants/glint_link_monitor.tsv (rtl/, in the mutant's copy) and without
# it (gold/, the copy's unmutated sources), as Yosys reads it for synthesis, at
# the parameters of lm_odd, whose three credits keep the pointer check in the
# gold design and drop it from the mutant. The runner starts eqy in the copy.
[gold]
read_slang +incdir+gold gold/glint_link_pkg.sv gold/glint_apb_slave.sv gold/glint_link_credit.sv gold/glint_link_sequence.sv gold/glint_link_flit_timer.sv gold/glint_link_counters.sv gold/glint_link_regs.sv gold/glint_link_monitor.sv --top glint_link_monitor -G CREDITS=3 -G FRAME_FLITS=5 -G SEQ_BITS=3 -G FLIT_TIMEOUT_CYCLES=17 -G CREDIT_TIMEOUT_CYCLES=23
prep -flatten -top glint_link_monitor
async2sync

[gate]
read_slang -f rtl/glint_link_monitor.f --top glint_link_monitor -G CREDITS=3 -G FRAME_FLITS=5 -G SEQ_BITS=3 -G FLIT_TIMEOUT_CYCLES=17 -G CREDIT_TIMEOUT_CYCLES=23
prep -flatten -top glint_link_monitor
async2sync

# The whole flattened monitor as one partition, proved by SAT induction.
[partition *]
merge *

[strategy sat]
use sat
depth 5
