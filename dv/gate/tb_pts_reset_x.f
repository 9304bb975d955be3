--timescale 1ns/1fs
-F ../../rtl/kt_pts.f
tb_pts_reset_x_order.sv
tb_pts_reset_x.sv
