# ============================================================================
# kt_cdc_mirror.sby : state mirror proofs
# ============================================================================
# prove: abc pdr, unbounded
# cover: every cover point reached within 60 solver steps
#
# Both clocks and both resets are free inputs, sampled in every step of the
# solver's own clock, so either clock may run at any rate against the other.
# No metastability is modelled, so a synchronizer takes exactly two edges,
# and a source reset clears dst_valid_o one edge sooner than it can in
# silicon.
# sby resolves the paths below from its working folder, so it must be
# started in formal/.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . kt_cdc_sync.sv kt_cdc_reset_sync.sv kt_cdc_mirror.sv kt_cdc_mirror_props.sv --top kt_cdc_mirror_props
prep -top kt_cdc_mirror_props

[files]
../rtl/kt_assert.svh
../rtl/kt_cdc_sync.sv
../rtl/kt_cdc_reset_sync.sv
../rtl/kt_cdc_mirror.sv
kt_cdc_mirror_props.sv
