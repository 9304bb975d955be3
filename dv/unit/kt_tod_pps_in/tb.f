+incdir+../../../rtl
+incdir+..
../../../rtl/kt_tod_pkg.sv
../../../rtl/kt_cdc_sync.sv
../../../rtl/kt_tod_pps_in.sv
tb_kt_tod_pps_in.sv
