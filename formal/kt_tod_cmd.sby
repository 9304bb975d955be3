# ============================================================================
# kt_tod_cmd.sby : command once-only proofs across both resets
# ============================================================================
# prove: bounded, abc bmc3 to 80 steps (about 100 s)
# cover: every cover point reached within 60 steps
#
# Both clock domains run on the solver's clock, one edge of each in every
# step, so the two clocks are equal here. Both resets, the command writes,
# their codes and the servo's busy level are free in every step. No
# metastability is modelled, so a synchronizer takes exactly two edges. The
# first command that comes back done is reached at step 49 (CoverDone), so
# the 80 steps hold the first copies after the resets and at least one full
# command with the resets around it.
#
# Neither free clocks nor an unbounded proof finished in time: abc pdr with
# multiclock on ran 13 minutes without a result, abc pdr on this model 20
# minutes, and abc bmc3 with multiclock on reached 44 steps in 2 minutes.
# Other clock ratios are run in simulation by dv/unit/kt_tod_cmd_path, on
# the same properties in formal/kt_tod_cmd_sva.sv.
#
# sby resolves the paths below from its working folder, so it must be
# started in formal/.

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 80
cover: mode cover
cover: depth 60

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . kt_tod_pkg.sv kt_cdc_sync.sv kt_cdc_reset_sync.sv kt_cdc_mirror.sv kt_tod_accum.sv kt_tod_counter.sv kt_tod_regs_cmd.sv kt_tod_cmd_sva.sv kt_tod_cmd_props.sv --top kt_tod_cmd_props
prep -flatten -top kt_tod_cmd_props

[files]
../rtl/kt_assert.svh
../rtl/kt_tod_pkg.sv
../rtl/kt_cdc_sync.sv
../rtl/kt_cdc_reset_sync.sv
../rtl/kt_cdc_mirror.sv
../rtl/kt_tod_accum.sv
../rtl/kt_tod_counter.sv
../rtl/kt_tod_regs_cmd.sv
kt_tod_cmd_sva.sv
kt_tod_cmd_props.sv
