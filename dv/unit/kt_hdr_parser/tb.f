+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_hdr_parser.sv
tb_frame_pkg.sv
tb_kt_hdr_parser.sv
