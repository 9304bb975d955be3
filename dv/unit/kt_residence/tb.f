+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_residue_check.sv
../../../rtl/kt_mul_signed.sv
../../../rtl/kt_residence.sv
../../../rtl/kt_egress_admit.sv
tb_kt_residence.sv
