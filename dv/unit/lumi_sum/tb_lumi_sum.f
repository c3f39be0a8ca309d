// =============================================================================
// tb_lumi_sum.f : matrix hit count testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lroc_mon_bunch.v
rtl/lroc_lumi_sum.v

// checkers
dv/checkers/lroc_lumi_sum_chk.sv

// testbench
dv/unit/lumi_sum/tb_lumi_sum.sv
