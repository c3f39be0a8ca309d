--timescale 1ns/1ps
-f rtl/lroc_chip.f
+incdir+dv/tb

// checkers outside the core column
dv/checkers/lroc_cmd_chk.sv
dv/checkers/lroc_cfg_chk.sv
dv/checkers/lroc_tmr_chk.sv
dv/checkers/lroc_trig_chk.sv
dv/checkers/lroc_mon_chk.sv
dv/checkers/lroc_evb_chk.sv
dv/checkers/lroc_lane_chk.sv
dv/checkers/lroc_eoc_chk.sv

// testbench
dv/tb/lroc_tb_pkg.sv
dv/tb/lroc_tb.sv
