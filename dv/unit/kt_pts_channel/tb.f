+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pts_pkg.sv
../../../rtl/kt_pts_descrambler.sv
../../../rtl/kt_pts_slot_tracker.sv
../../../rtl/kt_pts_start_detect.sv
../../../rtl/kt_pts_stamp_calc.sv
../../../rtl/kt_pts_channel.sv
../../../formal/kt_pts_stamps_sva.sv
tb_kt_pts_channel.sv
