# Proofs of glint_vital_driver's key control properties: one task per
# property group and parameter set, each on the whole block with the checker
# bound in. Every proof is unbounded (k-induction), with no abstraction: the
# default's 250-clock frame and 8192-clock refresh are proved as they are,
# with lemmas that tie the design's counters and flags to the checker's model
# of the specification (prove_tie_*, and the frame group's prove_frame_lemma_*
# that tie the edge counters to the frame). The ties, the credit count and the
# flags are proved in every task again. The cover task shows that the
# antecedents are reachable.
[tasks]
health_default   health kind base
health_small     health kind small
global_default   global kind base
global_small     global kind small
run_default      run kind base
run_small        run kind small
frame_default    frame kind base
frame_small      frame kind small
frame_tight      frame kind tight
frame_widest     frame kind widest
credit_default   credit kind base
credit_small     credit kind small
cover_small      cover cover_build

[options]
kind: mode prove
kind: depth 6
kind: timeout 240
cover: mode cover
# Long enough for a full first half after the longest start, and an expiry.
cover: depth 40
cover: timeout 240

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
# read_slang defines SYNTHESIS, so the concurrent forms (the RTL's own and
# the checker's sva_*) are not read; FORMAL brings in the reset assumption.
base: read_slang -D FORMAL -f tests/formal/glint_vital_driver_proof.f --top glint_vital_driver
# The small build: three outputs in the tightest frame of their window (SC =
# RB + 1 = 4) and a single sender credit, so that protocol faults happen; the
# same parameters as the SVA twins' small build.
small: read_slang -D FORMAL -f tests/formal/glint_vital_driver_proof.f --top glint_vital_driver -G NUM_OUTPUTS=3 -G HALF_PERIOD_CYCLES=16 -G READBACK_CYCLES=3 -G REFRESH_CYCLES=64 -G SENDER_CREDITS=1
# Most outputs in the shortest frame (SC = RB + 1 = 4), and the widest
# window in the longest half period.
tight: read_slang -D FORMAL -f tests/formal/glint_vital_driver_proof.f --top glint_vital_driver -G NUM_OUTPUTS=8 -G HALF_PERIOD_CYCLES=36 -G READBACK_CYCLES=3 -G REFRESH_CYCLES=16 -G SENDER_CREDITS=2
widest: read_slang -D FORMAL -f tests/formal/glint_vital_driver_proof.f --top glint_vital_driver -G NUM_OUTPUTS=1 -G HALF_PERIOD_CYCLES=65536 -G READBACK_CYCLES=32767 -G REFRESH_CYCLES=16777216 -G SENDER_CREDITS=16
# The small build with the shortest refresh, so that an expiry fits the depth.
cover_build: read_slang -D FORMAL -f tests/formal/glint_vital_driver_proof.f --top glint_vital_driver -G NUM_OUTPUTS=3 -G HALF_PERIOD_CYCLES=16 -G READBACK_CYCLES=3 -G REFRESH_CYCLES=16 -G SENDER_CREDITS=1
prep -top glint_vital_driver
select -set support n:*.prove_tie_* n:*.prove_credit_* n:*.prove_global_flags n:*.prove_health_flag
health: select -set keep n:*.prove_health_* @support
global: select -set keep n:*.prove_global_* @support
run: select -set keep n:*.prove_run_* @support
frame: select -set keep n:*.prove_frame_* n:*.prove_run_next_state @support
credit: select -set keep @support
cover: select -set keep n:*.cover_*
delete t:$check t:$check r:FLAVOR=assume %i %d @keep %d
# A renamed or dropped property must not pass unseen.
health: select -assert-count 15 t:$check r:FLAVOR=assert %i
global: select -assert-count 17 t:$check r:FLAVOR=assert %i
run: select -assert-count 17 t:$check r:FLAVOR=assert %i
frame: select -assert-count 22 t:$check r:FLAVOR=assert %i
credit: select -assert-count 14 t:$check r:FLAVOR=assert %i
cover: select -assert-count 12 t:$check r:FLAVOR=cover %i
select -assert-count 1 t:$check r:FLAVOR=assume %i

[files]
# Paths from the repository root, where make formal runs sby.
rtl rtl
tests/formal/glint_vital_driver_proof.f tests/formal/glint_vital_driver_proof.f
tests/formal/glint_vital_driver_checker.sv tests/formal/glint_vital_driver_checker.sv
tests/formal/glint_vital_driver_bind.sv tests/formal/glint_vital_driver_bind.sv
