# Proofs of glint_solver's key control properties: one task per property
# group and parameter set, each on the whole block with the checker bound in.
# Every proof is unbounded (k-induction or PDR); the cover tasks show that
# the antecedents of the properties are reachable.
[tasks]
p1_default     p1 kind base
p1_in3_out2    p1 kind in3_out2
p2_default     p2 pdr base
p2_in3_out2    p2 pdr in3_out2
p3_default     p3 kind tied base
p3_in3_out2    p3 kind tied in3_out2
p4_default     p4 kind tied base
p4_in3_out2    p4 kind tied in3_out2
p5_default     p5 kind base
p6_default     p6 kind tied base
p6_wdog_max    p6 kind tied wdog_max
p6_wdog_16     p6 kind tied deep wdog_16
p7_default     p7 kind base
cover_wdog_16  cover wdog_16
cover_in3_out2 cover in3_out2_wdog_16

[options]
kind: mode prove
kind: depth 12
# At the smallest watchdog the base case reaches past the first trip cycle.
deep: depth 20
pdr: mode prove
cover: mode cover
# Long enough for a watchdog trip at WDOG_CYCLES = 16, the smallest legal.
cover: depth 24
# A hung solver ends as TIMEOUT, which fails like FAIL and UNKNOWN.
kind: timeout 300
pdr: timeout 300
cover: timeout 300

[engines]
kind: smtbmc yices
# The order check needs an invariant on the buffer contents, which PDR
# finds and k-induction would need spelled out.
pdr: abc pdr
cover: smtbmc yices

[script]
# read_slang defines SYNTHESIS, so the concurrent forms (the RTL's own and
# the checker's sva_*) are not read; FORMAL brings in the reset assumption.
base: read_slang -D FORMAL -f tests/formal/proof.f --top glint_solver
in3_out2: read_slang -D FORMAL -f tests/formal/proof.f --top glint_solver -G IN_CREDITS=3 -G OUT_CREDITS=2
wdog_max: read_slang -D FORMAL -f tests/formal/proof.f --top glint_solver -G WDOG_CYCLES=16777216
wdog_16: read_slang -D FORMAL -f tests/formal/proof.f --top glint_solver -G WDOG_CYCLES=16
in3_out2_wdog_16: read_slang -D FORMAL -f tests/formal/proof.f --top glint_solver -G IN_CREDITS=3 -G OUT_CREDITS=2 -G WDOG_CYCLES=16
prep -top glint_solver
# Keep the group's assertions; p3, p4 and p6 also keep the counts that tie
# the design's state to the channels' (proved here again), which their
# induction needs.
p1: select -set keep n:*.prove_p1_*
p2: select -set keep n:*.prove_p2_*
tied: select -set support n:*.prove_p1_* n:*.prove_p2_*conservation n:*.prove_p2_*_match n:*.prove_p2_credit_after_pop n:*.prove_p4_pop_has_flit n:*.prove_p6_count_match n:*.prove_p7_zero_is_acc_zero
p3: select -set keep n:*.prove_p3_* @support
p4: select -set keep n:*.prove_p4_* @support
p5: select -set keep n:*.prove_p5_*
p6: select -set keep n:*.prove_p6_* n:*.prove_p3_p6_* @support
p7: select -set keep n:*.prove_p7_*
cover: select -set keep n:*.cover_*
delete t:$check t:$check r:FLAVOR=assume %i %d @keep %d
# A renamed or dropped property must not pass unseen.
p1: select -assert-count 5 t:$check r:FLAVOR=assert %i
p2: select -assert-count 7 t:$check r:FLAVOR=assert %i
p3: select -assert-count 23 t:$check r:FLAVOR=assert %i
p4: select -assert-count 18 t:$check r:FLAVOR=assert %i
p5: select -assert-count 4 t:$check r:FLAVOR=assert %i
p6: select -assert-count 16 t:$check r:FLAVOR=assert %i
p7: select -assert-count 3 t:$check r:FLAVOR=assert %i
cover: select -assert-count 10 t:$check r:FLAVOR=cover %i
select -assert-count 1 t:$check r:FLAVOR=assume %i

[files]
# Paths from the repository root, where make formal runs sby.
rtl rtl
tests/formal/proof.f tests/formal/proof.f
tests/formal/glint_solver_checker.sv tests/formal/glint_solver_checker.sv
tests/formal/glint_solver_bind.sv tests/formal/glint_solver_bind.sv
