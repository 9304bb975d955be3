# ============================================================================
# kt_delay_line.sby : delay line proofs
# ============================================================================
# prove: k-induction of depth 12, unbounded once both steps pass
# cover: every cover point reached within 20 cycles
#
# sby resolves the paths below from its working folder, so it must be
# started in formal/.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -I . kt_pkg.sv kt_delay_line.sv kt_delay_line_props.sv --top kt_delay_line_props
prep -top kt_delay_line_props

[files]
../rtl/kt_pkg.sv
../rtl/kt_assert.svh
../rtl/kt_delay_line.sv
kt_delay_line_props.sv
