+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pts_pkg.sv
../../../rtl/kt_pts_stamp_calc.sv
tb_kt_pts_stamp_calc.sv
