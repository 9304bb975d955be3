+incdir+../../../rtl
+incdir+..
../../../rtl/kt_tod_pkg.sv
../../../rtl/kt_tod_servo.sv
tb_kt_tod_servo.sv
