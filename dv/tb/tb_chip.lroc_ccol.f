// =============================================================================
// tb_chip.lroc_ccol.f : checkers verilated with the core column block
// =============================================================================
// The region buffer checker is left out, because bound into all 12,288 regions
// it made a full-matrix target run take over fourteen times its CPU time. It
// is bound by tb_col2.f and by the region and core column unit benches.
dv/checkers/lroc_ccol_chk.sv
