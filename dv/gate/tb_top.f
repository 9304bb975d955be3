+incdir+../tb
+define+KT_GATE_LEVEL
../../rtl/kt_pkg.sv
../tb/tb_fault_waivers.sv
../tb/tb_apb_if.sv
../tb/tb_pkg.sv
../tb/tb_mac_rx.sv
../tb/tb_fabric.sv
../tb/tb_mac_tx.sv
../tb/tb_apb.sv
../tb/tb_top.sv
../model/kt_model.c
