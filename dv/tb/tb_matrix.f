// =============================================================================
// tb_matrix.f : top-level testbench with the bound checkers
// =============================================================================
// In Verilator's hierarchical build the core column is verilated on its own,
// so a checker bound into it cannot reach its internal signals, and with the
// other checkers alone the two-column model did not link. The full-matrix
// Verilator runs use tb.f as it is, and the two-column Verilator runs use this
// list in a flat build (LROC_TB_FLAT).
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

// core column
dv/checkers/lroc_ccol_chk.sv
