--timescale 1ns/1ps
-f rtl/lroc_chip.f
dv/models/fakeram7_2048x39.v
+incdir+dv/tb
dv/tb/lroc_tb_pkg.sv
dv/tb/lroc_tb_deser.sv
dv/tb/lroc_tb.sv
