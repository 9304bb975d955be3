+define+TB_LATE_SYNC
+incdir+../../rtl
+incdir+../unit
kt_cdc_sync_late.sv
../../rtl/kt_cdc_reset_sync.sv
../../rtl/kt_cdc_mirror.sv
../../formal/kt_cdc_mirror_sva.sv
../unit/kt_cdc_mirror/tb_kt_cdc_mirror.sv
