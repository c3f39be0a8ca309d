--timescale 1ns/1ps
-f rtl/lroc_chip.f
+incdir+dv/tb
dv/tb/lroc_tb_pkg.sv
dv/tb/lroc_tb.sv
dv/checkers/lroc_trig_chk.sv
