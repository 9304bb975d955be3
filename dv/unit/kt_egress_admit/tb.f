+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_egress_admit.sv
../../../formal/kt_egress_admit_sva.sv
tb_kt_egress_admit.sv
