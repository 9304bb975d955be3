+incdir+../../../rtl
+incdir+..
../../../rtl/kt_tod_pkg.sv
../../../rtl/kt_tod_regs_cmd.sv
../../../rtl/kt_tod_regs.sv
tb_kt_tod_regs.sv
