// =============================================================================
// tb_chip.lroc_ccol.f : checkers verilated with the core column block
// =============================================================================
dv/checkers/lroc_ccol_chk.sv
