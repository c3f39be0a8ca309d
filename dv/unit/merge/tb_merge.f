// =============================================================================
// tb_merge.f : merging input testbench sources
// =============================================================================
+incdir+rtl

// design
rtl/lroc_merge_rx.v
rtl/lroc_merge_queue.v
rtl/lroc_merge.v

// checker
dv/checkers/lroc_merge_chk.sv

// testbench
+incdir+dv/unit/merge
dv/unit/merge/lroc_merge_model.sv
dv/unit/merge/tb_merge.sv
