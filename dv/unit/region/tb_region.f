// =============================================================================
// tb_region.f : region testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lib/lroc_sync.v
rtl/lib/lroc_ram.v
rtl/lroc_region.v
rtl/lroc_rbuf.v

// checkers
dv/checkers/lroc_rbuf_chk.sv

// testbench
dv/unit/region/lroc_region_model.sv
dv/unit/region/tb_region.sv
