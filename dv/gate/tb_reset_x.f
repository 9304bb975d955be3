-F ../../rtl/kt_tc.f
tb_reset_x.sv
