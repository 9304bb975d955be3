# ============================================================================
# kt_tod_accum.sby : segmented accumulator proofs
# ============================================================================
# prove: k-induction of depth 5, unbounded once both steps pass
# cover: every cover point reached within 12 cycles
#
# Period, adjustment and slew are free over their whole ranges. The harness
# lemmas read the segment and stage registers of the accumulator by their
# hierarchical names, so a renamed register fails the read, not the proof.
# sby resolves the paths below from its working folder, so it must be
# started in formal/.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I . kt_tod_pkg.sv kt_tod_accum.sv kt_tod_accum_props.sv --top kt_tod_accum_props
prep -top kt_tod_accum_props

[files]
../rtl/kt_tod_pkg.sv
../rtl/kt_assert.svh
../rtl/kt_tod_accum.sv
kt_tod_accum_props.sv
