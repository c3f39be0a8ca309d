// =============================================================================
// tb_chip.f : top-level testbench with the periphery checkers
// =============================================================================
// The full-matrix Verilator model uses this list with the core column as a
// hierarchical block. A checker bound inside the core column cannot be seen
// from the top there, so those checkers go in tb_chip.lroc_ccol.f, which the
// test runner adds to the core column's own verilation.
-f dv/tb/tb.f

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
