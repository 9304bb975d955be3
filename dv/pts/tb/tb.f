--timescale 1ns/1fs
+incdir+.
../model/kpm_dpi_pkg.sv
../model/kt_pts_model.c
-F ../../../rtl/kt_pts.f
tb_pts_clk_if.sv
tb_pts_tap_if.sv
tb_pts_apb_if.sv
tb_pts_pkg.sv
tb_pts_top.sv
