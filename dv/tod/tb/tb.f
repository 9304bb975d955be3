--timescale 1ns/1fs
+incdir+.
../model/ktm_dpi_pkg.sv
../model/kt_tod_model.c
-F ../../../rtl/kt_tod.f
tb_tod_clk_if.sv
tb_tod_time_if.sv
tb_tod_apb_if.sv
tb_tod_pkg.sv
tb_tod_top.sv
