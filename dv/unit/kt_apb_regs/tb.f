+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_apb_regs.sv
tb_kt_apb_regs.sv
kt_tc_regs_dpi.c
