// =============================================================================
// tb_evb.f : event builder testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lib/lroc_ram.v
rtl/lib/lroc_fifo.v
rtl/lroc_evb_pack.v
rtl/lroc_evb_tree.v
rtl/lroc_evb_tree_enc.v
rtl/lroc_evb.v

// checkers
dv/checkers/lroc_evb_chk.sv
dv/checkers/lroc_evb_tree_chk.sv

// testbench
+incdir+dv/unit/evb
dv/unit/tree/lroc_tree_model.sv
dv/unit/evb/lroc_evb_model.sv
dv/unit/evb/tb_evb.sv
