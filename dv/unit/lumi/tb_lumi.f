// =============================================================================
// tb_lumi.f : luminosity unit testbench sources
// =============================================================================
+incdir+rtl

// design
dv/models/fakeram7_2048x39.v
rtl/lib/lroc_ram.v
rtl/lib/lroc_fifo.v
rtl/lib/lroc_ram_sp.v
rtl/lroc_lumi_read.v
rtl/lroc_lumi.v

// checker
dv/checkers/lroc_lumi_chk.sv

// testbench
+incdir+dv/unit/lumi
dv/unit/lumi/lroc_lumi_model.sv
dv/unit/lumi/tb_lumi.sv
