--timescale 1ns/1fs
../../rtl/kt_pts_pkg.sv
tb_pts_reset_x_order.sv
tb_pts_reset_x.sv
