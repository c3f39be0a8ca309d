// =============================================================================
// tb_matrix.f : top-level testbench with the core column checker
// =============================================================================
// Verilator's hierarchical build verilates the core column on its own, so a
// checker bound from outside cannot reach its internal signals there. The
// core column checker is therefore added for the simulator only.
-f dv/tb/tb.f
dv/checkers/lroc_ccol_chk.sv
