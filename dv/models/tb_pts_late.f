--timescale 1ns/1fs
+incdir+../pts/tb
../pts/model/kpm_dpi_pkg.sv
../pts/model/kt_pts_model.c
-F kt_pts_late.f
../pts/tb/tb_pts_clk_if.sv
../pts/tb/tb_pts_tap_if.sv
../pts/tb/tb_pts_apb_if.sv
../pts/tb/tb_pts_pkg.sv
../pts/tb/tb_pts_top.sv
