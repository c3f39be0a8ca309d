// =============================================================================
// lroc_chip.f : chip build sources, lroc_top with 32 core columns
// =============================================================================
+incdir+rtl

// library wrappers
rtl/lib/lroc_sync.v
rtl/lib/lroc_sync_rst.v
rtl/lib/lroc_ram.v
rtl/lib/lroc_ram_sp.v
rtl/lib/lroc_fifo.v
rtl/lib/lroc_tmr.v

// periphery
rtl/lroc_rst.v
rtl/lroc_phase.v
rtl/lroc_cmd.v
rtl/lroc_cfg.v
rtl/lroc_trig.v
rtl/lroc_trig_queue.v
rtl/lroc_trig_timeout.v
rtl/lroc_trig_window.v
rtl/lroc_trig_drain.v
rtl/lroc_mon.v
rtl/lroc_mon_bunch.v
rtl/lroc_mon_cnt.v
rtl/lroc_mon_inj.v
rtl/lroc_mon_stamp.v
rtl/lroc_mon_svc.v
rtl/lroc_evb.v
rtl/lroc_evb_pack.v
rtl/lroc_evb_tree.v
rtl/lroc_evb_tree_enc.v
rtl/lroc_stripe.v
rtl/lroc_lane.v
rtl/lroc_lumi_sum.v
rtl/lroc_lumi.v
rtl/lroc_lumi_read.v
rtl/lroc_merge_rx.v
rtl/lroc_merge_queue.v
rtl/lroc_merge.v

// matrix
rtl/lroc_region.v
rtl/lroc_rbuf.v
rtl/lroc_ccol.v
rtl/lroc_eoc.v

// top level
rtl/lroc_top.v
