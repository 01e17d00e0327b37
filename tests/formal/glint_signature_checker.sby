# Proofs of glint_signature_checker's key control properties: one task per
# property group and STORE_BYTES (256, the default; 1, the smallest; 77, odd),
# each on the whole block with the checker bound in and every input free after
# the first reset. Every proof is unbounded (k-induction), with no abstraction:
# the checker's cycle model is tied to the observation nets by the sequence
# group's lemmas, which are proved in every task again. The anyengine tasks
# prove all control groups with the CRC register cut free (any value in any
# cycle, a stuck or broken engine among them), since the control properties
# read the register only as the design shows it. The cover tasks show that the
# antecedents are reachable: the known-answer failure only with the free
# register, since the real engine always computes the catalogue's value.
[tasks]
seq_default       seq     kind base
seq_small         seq     kind small
seq_odd           seq     kind odd
release_default   release kind base
release_small     release kind small
release_odd       release kind odd
status_default    status  kind base
status_small      status  kind small
status_odd        status  kind odd
bus_default       bus     kind base
bus_small         bus     kind small
bus_odd           bus     kind odd
engine_default    engine  kind base
engine_small      engine  kind small
engine_odd        engine  kind odd
anyengine_default control kind base freereg
anyengine_small   control kind small freereg
anyengine_odd     control kind odd freereg
cover_small       cover realcover small
cover_anyengine   cover freecover small freereg

[options]
kind: mode prove
kind: depth 4
kind: timeout 300
cover: mode cover
# Two boots at STORE_BYTES 1 (a pass is cycle 11, the release cycle 12) with a
# reset in the first one's read, and the cycles of reset around them.
cover: depth 30
cover: timeout 300

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
# read_slang defines SYNTHESIS, so the concurrent forms (the RTL's own and
# the checker's sva_*) are not read; FORMAL brings in the reset assumption
# and the cover properties.
base: read_slang -D FORMAL -f tests/formal/glint_signature_checker_proof.f --top glint_signature_checker
small: read_slang -D FORMAL -f tests/formal/glint_signature_checker_proof.f --top glint_signature_checker -G STORE_BYTES=1
odd: read_slang -D FORMAL -f tests/formal/glint_signature_checker_proof.f --top glint_signature_checker -G STORE_BYTES=77
prep -top glint_signature_checker
# The engine's register as a free input: every value the register can take,
# in reset too.
freereg: cutpoint w:u_crc32.crc_q
select -set support n:*.prove_seq_*
seq: select -set keep @support
release: select -set keep n:*.prove_release_* @support
status: select -set keep n:*.prove_status_* @support
# The code bus after the pass is stated on pass_o: the status group's tie of
# pass_o to the model is its lemma.
bus: select -set keep n:*.prove_bus_* n:*.prove_status_exact @support
engine: select -set keep n:*.prove_engine_* @support
control: select -set keep n:*.prove_release_* n:*.prove_status_* n:*.prove_bus_* @support
realcover: select -set keep n:*.cover_* n:*.cover_kat_* %d
freecover: select -set keep n:*.cover_*
delete t:$check t:$check r:FLAVOR=assume %i %d @keep %d
# A renamed or dropped property must not pass unseen.
seq: select -assert-count 7 t:$check r:FLAVOR=assert %i
release: select -assert-count 12 t:$check r:FLAVOR=assert %i
status: select -assert-count 12 t:$check r:FLAVOR=assert %i
bus: select -assert-count 16 t:$check r:FLAVOR=assert %i
engine: select -assert-count 10 t:$check r:FLAVOR=assert %i
control: select -assert-count 25 t:$check r:FLAVOR=assert %i
realcover: select -assert-count 7 t:$check r:FLAVOR=cover %i
freecover: select -assert-count 9 t:$check r:FLAVOR=cover %i
freereg: select -assert-count 1 t:$anyseq
select -assert-count 1 t:$check r:FLAVOR=assume %i

[files]
# Paths from the repository root, where make formal runs sby.
rtl rtl
tests/formal/glint_signature_checker_proof.f tests/formal/glint_signature_checker_proof.f
tests/formal/glint_signature_checker_checker.sv tests/formal/glint_signature_checker_checker.sv
tests/formal/glint_signature_checker_bind.sv tests/formal/glint_signature_checker_bind.sv
