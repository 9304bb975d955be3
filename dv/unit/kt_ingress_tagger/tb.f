+incdir+../../../rtl
+incdir+..
../../../rtl/kt_pkg.sv
../../../rtl/kt_hdr_parser.sv
../../../rtl/kt_ingress_tagger.sv
../kt_hdr_parser/tb_frame_pkg.sv
tb_kt_ingress_tagger.sv
