+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_residue_check.sv
../../../rtl/kt_corr_adder.sv
tb_kt_corr_adder.sv
