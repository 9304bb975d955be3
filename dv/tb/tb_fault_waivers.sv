// ============================================================================
// tb_fault_waivers.sv : lint waivers for the upset injection points
// ============================================================================
// The fault tests force the registers below for one step to flip a bit, and
// the lint counts the force as a second writer of an always_ff variable. The
// file is read ahead of the RTL so that the waivers apply to those files.
`ifndef KT_GATE_LEVEL
`ifdef VERILATOR
`verilator_config
lint_off -rule MULTIDRIVEN -file "*/kt_residence.sv" -match "*'residence_q'"
lint_off -rule MULTIDRIVEN -file "*/kt_residence.sv" -match "*'scaled_q'"
lint_off -rule MULTIDRIVEN -file "*/kt_residence.sv" -match "*'hold_q'"
lint_off -rule MULTIDRIVEN -file "*/kt_residence.sv" -match "*'high_diff_q'"
lint_off -rule MULTIDRIVEN -file "*/kt_residence.sv" -match "*'low_carry_q'"
lint_off -rule MULTIDRIVEN -file "*/kt_mul_signed.sv" -match "*'op_res_q'"
lint_off -rule MULTIDRIVEN -file "*/kt_mul_signed.sv" -match "*'op_rr_q'"
lint_off -rule MULTIDRIVEN -file "*/kt_mul_signed.sv" -match "*'product_q'"
lint_off -rule MULTIDRIVEN -file "*/kt_corr_adder.sv" -match "*'sum_q'"
`endif
`endif
