+incdir+../../rtl
../../rtl/kt_pts_pkg.sv
kt_cdc_sync_late.sv
../../rtl/kt_cdc_reset_sync.sv
../../rtl/kt_cdc_mirror.sv
../../rtl/kt_pts_descrambler.sv
../../rtl/kt_pts_slot_tracker.sv
../../rtl/kt_pts_start_detect.sv
../../rtl/kt_pts_stamp_calc.sv
../../rtl/kt_pts_channel.sv
../../rtl/kt_pts_regs.sv
../../rtl/kt_pts_top.sv
