// =============================================================================
// tb_tree.f : tree-record unit and packer testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lib/lroc_ram.v
rtl/lib/lroc_fifo.v
rtl/lroc_evb_tree.v
rtl/lroc_evb_tree_enc.v
rtl/lroc_evb_pack.v

// checkers
dv/checkers/lroc_evb_tree_chk.sv

// testbench
+incdir+dv/unit/tree
dv/unit/tree/lroc_tree_model.sv
dv/unit/tree/tb_tree.sv
