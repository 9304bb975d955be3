+incdir+.
tb_fault_waivers.sv
-F ../../rtl/kt_tc.f
tb_apb_if.sv
tb_pkg.sv
tb_mac_rx.sv
tb_fabric.sv
tb_mac_tx.sv
tb_apb.sv
tb_top.sv
../model/kt_model.c
