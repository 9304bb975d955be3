+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_lane_editor.sv
tb_kt_lane_editor.sv
