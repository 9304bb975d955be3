+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_csum_repair.sv
tb_kt_csum_repair.sv
