+incdir+../../../rtl
+incdir+..
../../../rtl/kt_cdc_sync.sv
../../../rtl/kt_cdc_reset_sync.sv
../../../rtl/kt_cdc_mirror.sv
../../../formal/kt_cdc_mirror_sva.sv
tb_kt_cdc_mirror.sv
