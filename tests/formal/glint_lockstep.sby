# Proofs of glint_lockstep's release, trip, fail-safe and delay properties:
# one task per property group and DELAY_CYCLES (0, 2 and 8), each on the
# whole comparator with the checker bound in and every input free after the
# first reset. Every proof is unbounded (k-induction, or PDR for the
# fail-safe group); the cover tasks show that the antecedents are reachable,
# a real difference in each group's self-test steps among them.
[tasks]
release_d0   release  kind d0
release_d2   release  kind d2
release_d8   release  kind d8
trip_d0      trip     kind d0
trip_d2      trip     kind d2
trip_d8      trip     kind d8
fail_safe_d0 failsafe pdr d0
fail_safe_d2 failsafe pdr d2
fail_safe_d8 failsafe pdr d8
delay_d0     delay    kind d0
delay_d2     delay    kind d2
delay_d8     delay    kind d8
cover_d0     cover d0
cover_d2     cover d2
cover_d8     cover d8

[options]
kind: mode prove
# Beyond the longest delay line, so that the induction sees it fill.
kind: depth 12
pdr: mode prove
cover: mode cover
# Long enough for a passing power-on self-test (70 steps) and a difference
# in lane B's last steps.
cover: depth 75
# A hung proof ends as TIMEOUT, which fails like FAIL and UNKNOWN.
timeout 300

[engines]
kind: smtbmc yices
# The failing-bit register needs the sequencer's bit index to stay within
# the bundle, an invariant PDR finds and a short induction would not see:
# an index beyond it waits 16 cycles before it can trip.
pdr: abc pdr
cover: smtbmc yices

[script]
# read_slang defines SYNTHESIS, so the concurrent forms (the RTL's own and
# the checker's sva_*) are not read; FORMAL brings in the reset assumption
# and the cover properties.
d0: read_slang -D FORMAL -f tests/formal/glint_lockstep_proof.f --top glint_lockstep -G DELAY_CYCLES=0
d2: read_slang -D FORMAL -f tests/formal/glint_lockstep_proof.f --top glint_lockstep -G DELAY_CYCLES=2
d8: read_slang -D FORMAL -f tests/formal/glint_lockstep_proof.f --top glint_lockstep -G DELAY_CYCLES=8
# A renamed or dropped property must not pass unseen. Counted as read, since
# prep removes or merges checks that it finds constant (at D = 0 the shadow's
# stream and the compared bundle are the inputs' own nets).
release: select -assert-count 4 t:$check r:FLAVOR=assert %i n:*.prove_release_* %i
trip: select -assert-count 3 t:$check r:FLAVOR=assert %i n:*.prove_trip_* %i
failsafe: select -assert-count 12 t:$check r:FLAVOR=assert %i n:*.prove_fail_safe_* %i
delay: select -assert-count 5 t:$check r:FLAVOR=assert %i n:*.prove_delay_* %i
cover: select -assert-count 17 t:$check r:FLAVOR=cover %i n:*.cover_* %i
select -assert-count 1 t:$check r:FLAVOR=assume %i
prep -top glint_lockstep
release: select -set keep n:*.prove_release_*
trip: select -set keep n:*.prove_trip_*
failsafe: select -set keep n:*.prove_fail_safe_*
delay: select -set keep n:*.prove_delay_*
cover: select -set keep n:*.cover_*
delete t:$check t:$check r:FLAVOR=assume %i %d @keep %d

[files]
# Paths from the repository root, where make formal runs sby.
rtl rtl
tests/formal/glint_lockstep_proof.f tests/formal/glint_lockstep_proof.f
tests/formal/glint_lockstep_checker.sv tests/formal/glint_lockstep_checker.sv
tests/formal/glint_lockstep_bind.sv tests/formal/glint_lockstep_bind.sv
