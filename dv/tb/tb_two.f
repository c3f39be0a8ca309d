// =============================================================================
// tb_two.f : two chips on one command line with the bound checkers
// =============================================================================
// Both chips are two-column tops in one flat Verilator model. The checkers are
// those of tb_matrix.f and bind into both chips.
--timescale 1ns/1ps
-f rtl/lroc_chip.f
dv/models/fakeram7_2048x39.v
+incdir+dv/tb
dv/tb/lroc_tb_pkg.sv
dv/tb/lroc_tb2_pkg.sv
dv/tb/lroc_tb2.sv

// outside the core column
dv/checkers/lroc_cmd_chk.sv
dv/checkers/lroc_cfg_chk.sv
dv/checkers/lroc_tmr_chk.sv
dv/checkers/lroc_trig_chk.sv
dv/checkers/lroc_mon_chk.sv
dv/checkers/lroc_evb_chk.sv
dv/checkers/lroc_evb_tree_chk.sv
dv/checkers/lroc_lane_chk.sv
dv/checkers/lroc_stripe_chk.sv
dv/checkers/lroc_eoc_chk.sv
dv/checkers/lroc_lumi_chk.sv
dv/checkers/lroc_merge_chk.sv

// core column
dv/checkers/lroc_ccol_chk.sv
