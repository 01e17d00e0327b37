# Proofs of glint_link_monitor's key control properties: one task per
# property group and parameter set, each on the whole block with the checker
# bound in and every input free after the first reset (channel, APB and
# rst_ni). Every proof is unbounded (k-induction), with no abstraction: the
# checker's model of the specification is tied to the design's unit state
# by lemmas (prove_tie_*, with the model's own invariants prove_model_*),
# which the tasks prove again. The parameter sets are the unit bench's: the
# defaults (timeouts 4,096), the smallest build (timeouts 16), the odd one
# (timeouts 17 and 23) and the wide one (16 credits, 64-flit frames, timeouts
# 16 and 24); the timeout group also at the largest timeouts (16,777,216).
# On the wide build the flags, counter, capture and APB groups take the
# credit-timeout strobe as the design shows it, which the timeout group
# proves there. The cover tasks show that the antecedents are reachable.
[tasks]
credit_default   credit   kind base
credit_min       credit   kind min
credit_odd       credit   kind odd
credit_wide      credit   kind wide
sequence_default sequence kind base
sequence_min     sequence kind min
sequence_odd     sequence kind odd
sequence_wide    sequence kind wide
timeout_default  timeout  kind base
timeout_min      timeout  kind min
timeout_odd      timeout  kind odd
timeout_wide     timeout  kind wide
timeout_max      timeout  kind max
flags_default    flags    kind base allties
flags_min        flags    kind min allties
flags_odd        flags    kind odd allties
flags_wide       flags    kind widegiven
count_default    count    kind base allties
count_min        count    kind min allties
count_odd        count    kind odd allties
count_wide       count    kind widegiven
capture_default  capture  kind base allties
capture_min      capture  kind min allties
capture_odd      capture  kind odd allties
capture_wide     capture  kind widegiven
apb_default      apb      kind base allties
apb_min          apb      kind min allties
apb_odd          apb      kind odd allties
apb_wide         apb      kind widegiven
cover_odd        cover    cover_all odd
cover_default    cover    cover_short base

[options]
kind: mode prove
# The ties make every property inductive in one step (the prove_* are
# immediate assertions); the base case is the reset cycle.
kind: depth 1
# timeout_wide takes about 170 s alone and more beside the other CI goals;
# the limit only catches a solver that hangs.
kind: timeout 900
cover: mode cover
# The odd build's credit timeouts: a flit in cycle 1 times out in cycle 24,
# one behind it a cycle or more later, after the reset cycle.
cover: depth 32
cover: timeout 300

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
# read_slang defines SYNTHESIS, so the concurrent forms (the RTL's own and
# the checker's sva_*) are not read; FORMAL brings in the reset assumption,
# the cover properties and the checker's prove_* as immediate assertions.
base: read_slang -D FORMAL -f tests/formal/glint_link_monitor_proof.f --top glint_link_monitor
min: read_slang -D FORMAL -f tests/formal/glint_link_monitor_proof.f --top glint_link_monitor -G CREDITS=1 -G FRAME_FLITS=1 -G SEQ_BITS=1 -G FLIT_TIMEOUT_CYCLES=16 -G CREDIT_TIMEOUT_CYCLES=16
odd: read_slang -D FORMAL -f tests/formal/glint_link_monitor_proof.f --top glint_link_monitor -G CREDITS=3 -G FRAME_FLITS=5 -G SEQ_BITS=3 -G FLIT_TIMEOUT_CYCLES=17 -G CREDIT_TIMEOUT_CYCLES=23
wide: read_slang -D FORMAL -f tests/formal/glint_link_monitor_proof.f --top glint_link_monitor -G CREDITS=16 -G FRAME_FLITS=64 -G SEQ_BITS=8 -G FLIT_TIMEOUT_CYCLES=16 -G CREDIT_TIMEOUT_CYCLES=24
# The flags, counters, capture and APB on the wide build: the credit-timeout
# strobe as the cause (the timeout group proves it on the same build).
widegiven: read_slang -D FORMAL -D GLINT_LINK_CREDIT_TIMEOUT_GIVEN -f tests/formal/glint_link_monitor_proof.f --top glint_link_monitor -G CREDITS=16 -G FRAME_FLITS=64 -G SEQ_BITS=8 -G FLIT_TIMEOUT_CYCLES=16 -G CREDIT_TIMEOUT_CYCLES=24
max: read_slang -D FORMAL -f tests/formal/glint_link_monitor_proof.f --top glint_link_monitor -G FLIT_TIMEOUT_CYCLES=16777216 -G CREDIT_TIMEOUT_CYCLES=16777216
prep -top glint_link_monitor
# Each group keeps the lemmas its induction needs: the credit group H's,
# the sequence group the frame's, the timeout group the queue's, the flit
# timer's and the time base's; the groups that read every cause strobe all.
select -set support n:*.prove_model_* n:*.prove_tie_*
widegiven: select -set support @support n:*.prove_tie_queue %d
credit: select -set keep n:*.prove_credit_* n:*.prove_model_queue n:*.prove_tie_held
sequence: select -set keep n:*.prove_sequence_* n:*.prove_tie_sequence
timeout: select -set keep n:*.prove_timeout_* n:*.prove_model_queue n:*.prove_model_counts n:*.prove_tie_held n:*.prove_tie_queue n:*.prove_tie_timer n:*.prove_tie_time
flags: select -set keep n:*.prove_flags_* @support
count: select -set keep n:*.prove_count_* @support
capture: select -set keep n:*.prove_capture_* @support
apb: select -set keep n:*.prove_apb_* @support
cover_all: select -set keep n:*.cover_*
# At 4,096-cycle timeouts only the covers that need no timeout.
cover_short: select -set keep n:*.cover_* n:*.cover_timeout_* %d
delete t:$check t:$check r:FLAVOR=assume %i %d @keep %d
# A renamed or dropped property must not pass unseen.
credit_default: select -assert-count 7 t:$check r:FLAVOR=assert %i
credit_wide: select -assert-count 7 t:$check r:FLAVOR=assert %i
# With 1 and 3 credits H fills its width: the range check is constant and
# Yosys drops it.
credit_min: select -assert-count 6 t:$check r:FLAVOR=assert %i
credit_odd: select -assert-count 6 t:$check r:FLAVOR=assert %i
sequence: select -assert-count 3 t:$check r:FLAVOR=assert %i
timeout: select -assert-count 10 t:$check r:FLAVOR=assert %i
flags: select -assert-count 7 t:$check r:FLAVOR=assert %i n:*.prove_flags_* %i
count: select -assert-count 5 t:$check r:FLAVOR=assert %i n:*.prove_count_* %i
capture: select -assert-count 4 t:$check r:FLAVOR=assert %i n:*.prove_capture_* %i
apb: select -assert-count 6 t:$check r:FLAVOR=assert %i n:*.prove_apb_* %i
allties: select -assert-count 11 t:$check r:FLAVOR=assert %i n:*.prove_model_* n:*.prove_tie_* %u %i
widegiven: select -assert-count 10 t:$check r:FLAVOR=assert %i n:*.prove_model_* n:*.prove_tie_* %u %i
cover_all: select -assert-count 21 t:$check r:FLAVOR=cover %i
cover_short: select -assert-count 15 t:$check r:FLAVOR=cover %i
select -assert-count 1 t:$check r:FLAVOR=assume %i

[files]
# Paths from the repository root, where make formal runs sby.
rtl rtl
tests/formal/glint_link_monitor_proof.f tests/formal/glint_link_monitor_proof.f
tests/formal/glint_link_monitor_checker.sv tests/formal/glint_link_monitor_checker.sv
tests/formal/glint_link_monitor_bind.sv tests/formal/glint_link_monitor_bind.sv
