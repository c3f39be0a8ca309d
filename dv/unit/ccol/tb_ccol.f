// =============================================================================
// tb_ccol.f : core column testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lib/lroc_sync.v
rtl/lib/lroc_sync_rst.v
rtl/lib/lroc_ram.v
rtl/lib/lroc_fifo.v
rtl/lroc_region.v
rtl/lroc_rbuf.v
rtl/lroc_ccol.v
rtl/lroc_eoc.v

// checkers
dv/checkers/lroc_rbuf_chk.sv
dv/checkers/lroc_ccol_chk.sv
dv/checkers/lroc_eoc_chk.sv

// testbench
dv/unit/region/lroc_region_model.sv
dv/unit/ccol/lroc_ccol_model.sv
dv/unit/ccol/tb_ccol.sv
