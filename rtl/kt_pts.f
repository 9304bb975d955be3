+incdir+.
kt_pts_pkg.sv
kt_cdc_sync.sv
kt_cdc_reset_sync.sv
kt_cdc_mirror.sv
kt_pts_descrambler.sv
kt_pts_slot_tracker.sv
kt_pts_start_detect.sv
kt_pts_stamp_calc.sv
kt_pts_channel.sv
kt_pts_regs.sv
kt_pts_top.sv
