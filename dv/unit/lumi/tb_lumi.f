// =============================================================================
// tb_lumi.f : luminosity unit testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lroc_lumi.v

// testbench
+incdir+dv/unit/lumi
dv/unit/lumi/lroc_lumi_model.sv
dv/unit/lumi/tb_lumi.sv
