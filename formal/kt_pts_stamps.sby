# ============================================================================
# kt_pts_stamps.sby : frame start to stamp proofs
# ============================================================================
# prove: k-induction of depth 12, unbounded once both steps pass
# cover: every cover point reached within 24 cycles
#
# Both channels run on the solver's clock, each with its own reset. The
# harness is flattened so that the stamp arithmetic, which no property reads,
# drops out of the model. sby resolves the paths below from its working
# folder, so it must be started in formal/.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . kt_pts_pkg.sv kt_pts_descrambler.sv kt_pts_slot_tracker.sv kt_pts_start_detect.sv kt_pts_stamp_calc.sv kt_pts_channel.sv kt_pts_stamps_sva.sv kt_pts_stamps_props.sv --top kt_pts_stamps_props
prep -flatten -top kt_pts_stamps_props

[files]
../rtl/kt_pts_pkg.sv
../rtl/kt_assert.svh
../rtl/kt_pts_descrambler.sv
../rtl/kt_pts_slot_tracker.sv
../rtl/kt_pts_start_detect.sv
../rtl/kt_pts_stamp_calc.sv
../rtl/kt_pts_channel.sv
kt_pts_stamps_sva.sv
kt_pts_stamps_props.sv
