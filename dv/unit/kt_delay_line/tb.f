+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_delay_line.sv
../../../formal/kt_delay_line_sva.sv
tb_kt_delay_line.sv
