// =============================================================================
// tb_matrix.f : top-level testbench with the bound checkers
// =============================================================================
// Used by the simulator and by the flat two-column Verilator model
// (LROC_TB_FLAT). The region buffer checker is added by tb_col2.f only.
-f dv/tb/tb_chip.f

// core column
dv/checkers/lroc_ccol_chk.sv
