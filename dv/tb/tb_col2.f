// =============================================================================
// tb_col2.f : top-level testbench with every checker, two core columns
// =============================================================================
// The region buffer checker binds into every region. On the full matrix the
// simulator did not reach the first crossing with it, so it is bound in the
// two-column build only.
-f dv/tb/tb_matrix.f
dv/checkers/lroc_rbuf_chk.sv
