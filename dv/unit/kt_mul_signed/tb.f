+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_residue_check.sv
../../../rtl/kt_mul_signed.sv
tb_kt_mul_signed.sv
