../../rtl/kt_pkg.sv
tb_reset_x.sv
