# ============================================================================
# kt_egress_admit.sby : egress admission proofs
# ============================================================================
# prove: abc pdr, unbounded
# cover: every cover point reached within 24 cycles
#
# sby resolves the paths below from its working folder, so it must be
# started in formal/.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . kt_pkg.sv kt_egress_admit.sv kt_egress_admit_props.sv --top kt_egress_admit_props
prep -top kt_egress_admit_props

[files]
../rtl/kt_pkg.sv
../rtl/kt_assert.svh
../rtl/kt_egress_admit.sv
kt_egress_admit_props.sv
