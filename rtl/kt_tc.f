+incdir+.
kt_pkg.sv
kt_residue_check.sv
kt_hdr_parser.sv
kt_ingress_tagger.sv
kt_egress_admit.sv
kt_mul_signed.sv
kt_residence.sv
kt_corr_adder.sv
kt_csum_repair.sv
kt_delay_line.sv
kt_lane_editor.sv
kt_apb_regs.sv
kt_tc_top.sv
