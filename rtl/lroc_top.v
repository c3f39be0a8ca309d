// =============================================================================
// lroc_top.v : Leominster-ROC digital core top level
// =============================================================================
`include "lroc_defs.vh"

module lroc_top #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                                            clk_per,
    input  wire                                            clk_bx,
    input  wire                                            rst_per_n,
    input  wire                                            rst_bx_n,
    input  wire [                         `LROC_CMD_W-1:0] cmd_i,
    input  wire [                     `LROC_CHIP_ID_W-1:0] chip_id_i,
    input  wire                                            tagged_i,
    input  wire [                        `LROC_LANE_W-1:0] merge_i,
    input  wire [             N_COL*`LROC_PIX_PER_COL-1:0] disc_i,
    output wire [             N_COL*`LROC_PIX_PER_COL-1:0] inj_o,
    output wire [N_COL*`LROC_PIX_PER_COL*`LROC_TRIM_W-1:0] trim_o,
    output wire [            `LROC_LANES*`LROC_LANE_W-1:0] lane_o,
    output wire                                            busy_o
);

  localparam CW_TRIG_W = `LROC_CW_TRIG_W;
  localparam CW_RELOAD_W = `LROC_CW_RELOAD_W;
  localparam CW_CFG_W = `LROC_CW_CFG_W;

  // ---------------------------------------------------------------------------
  // Resets and crossing phase
  // ---------------------------------------------------------------------------
  wire                     rst_per;
  wire                     rst_bx;
  wire                     rst_any_per;
  wire                     rst_any_bx;
  wire                     rst_bx_per;
  wire [`LROC_PHASE_W-1:0] bx_phase;

  lroc_rst u_rst (
      .clk_bx     (clk_bx),
      .rst_per_n  (rst_per_n),
      .rst_bx_n   (rst_bx_n),
      .rst_per    (rst_per),
      .rst_bx     (rst_bx),
      .rst_any_per(rst_any_per),
      .rst_any_bx (rst_any_bx),
      .rst_bx_per (rst_bx_per)
  );

  lroc_phase u_phase (
      .clk_per (clk_per),
      .clk_bx  (clk_bx),
      .rst_per (rst_per),
      .rst_bx  (rst_bx),
      .bx_phase(bx_phase)
  );

  // ---------------------------------------------------------------------------
  // Strap pins
  // ---------------------------------------------------------------------------
  wire [`LROC_CHIP_ID_W-1:0] chip_id_pins;
  wire                       tagged_pin;
  wire [`LROC_CHIP_ID_W-1:0] chip_id;
  wire                       chip_tagged;

  lroc_sync #(
      .WIDTH(`LROC_CHIP_ID_W + 1)
  ) u_chip_id_sync (
      .clk(clk_per),
      .d  ({tagged_i, chip_id_i}),
      .q  ({tagged_pin, chip_id_pins})
  );

  // ---------------------------------------------------------------------------
  // Command decoder
  // ---------------------------------------------------------------------------
  wire                       cmd_locked;
  wire                       cmd_tags_checked;
  wire                       cmd_bad_frame;
  wire                       cmd_trig_valid;
  wire [    `LROC_TAG_W-1:0] cmd_trig_tag;
  wire                       cmd_trig_first;
  wire                       cmd_req_valid;
  wire [    `LROC_TAG_W-1:0] cmd_req_tag;
  wire                       cmd_clear;
  wire                       cmd_bcr;
  wire                       cmd_ecr;
  wire                       cmd_inject;
  wire                       cmd_reg_wr_valid;
  wire                       cmd_reg_rd_valid;
  wire [  `LROC_RADDR_W-1:0] cmd_reg_addr;
  wire [`LROC_RDATA16_W-1:0] cmd_reg_wdata;

  lroc_cmd u_cmd (
      .clk_per       (clk_per),
      .rst_per       (rst_per),
      .bx_phase      (bx_phase),
      .cmd_i         (cmd_i),
      .chip_id       (chip_id),
      .locked        (cmd_locked),
      .bad_frame     (cmd_bad_frame),
      .m_trig_valid  (cmd_trig_valid),
      .m_trig_tag    (cmd_trig_tag),
      .m_trig_first  (cmd_trig_first),
      .tags_checked  (cmd_tags_checked),
      .m_req_valid   (cmd_req_valid),
      .m_req_tag     (cmd_req_tag),
      .clear         (cmd_clear),
      .bcr           (cmd_bcr),
      .ecr           (cmd_ecr),
      .inject        (cmd_inject),
      .m_reg_wr_valid(cmd_reg_wr_valid),
      .m_reg_rd_valid(cmd_reg_rd_valid),
      .m_reg_addr    (cmd_reg_addr),
      .m_reg_wdata   (cmd_reg_wdata)
  );

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  wire [       `LROC_STAMP_W-1:0] cfg_latency;
  wire [       `LROC_STAMP_W-1:0] cfg_latency_eff;
  wire [      `LROC_WINDOW_W-1:0] cfg_window;
  wire                            cfg_request_mode;
  wire                            cfg_tree_format;
  wire [     `LROC_TIMEOUT_W-1:0] cfg_timeout;
  wire [      `LROC_HITCAP_W-1:0] cfg_hit_cap;
  wire [   `LROC_PACK_HOLD_W-1:0] cfg_pack_hold;
  wire [    `LROC_LANE_CNT_W-1:0] cfg_lanes;
  wire [               N_COL-1:0] cfg_col_mask;
  wire [        `LROC_BCNT_W-1:0] cfg_orbit;
  wire                            cfg_inj_auto;
  wire [  `LROC_INJ_COARSE_W-1:0] cfg_inj_coarse;
  wire [    `LROC_INJ_FINE_W-1:0] cfg_inj_fine;
  wire [   `LROC_INJ_WIDTH_W-1:0] cfg_inj_width;
  wire [`LROC_MON_INTERVAL_W-1:0] cfg_mon_interval;
  wire [`LROC_DSY_INTERVAL_W-1:0] cfg_dsy_interval;
  wire                            cfg_lumi_enable;
  wire [      `LROC_LUMI_K_W-1:0] cfg_lumi_k;
  wire                            cfg_forward;
  wire                            cfg_latency_written;
  wire                            cfg_orbit_written;
  wire                            cfg_correction;
  wire                            mon_wr_valid;
  wire                            mon_rd_valid;
  wire [       `LROC_RADDR_W-1:0] mon_addr;
  wire [     `LROC_RDATA16_W-1:0] mon_wdata;
  wire [     `LROC_RDATA16_W-1:0] mon_rdata;
  wire [            CW_CFG_W-1:0] cw_cfg;
  wire [               N_COL-1:0] col_rvalid;
  wire [ N_COL*`LROC_RDATA_W-1:0] col_rdata;
  wire                            stamp_req_valid;
  wire [ `LROC_REGION_ADDR_W-1:0] stamp_req_region;
  wire                            stamp_req_ready;
  wire                            stamp_rsp_valid;
  wire [       `LROC_STAMP_W-1:0] stamp_rsp_data;
  wire                            rb_valid;
  wire [       `LROC_RADDR_W-1:0] rb_addr;
  wire [     `LROC_RDATA16_W-1:0] rb_data;
  wire                            rb_ready;

  lroc_cfg #(
      .N_COL(N_COL)
  ) u_cfg (
      .clk_per           (clk_per),
      .rst_per           (rst_per),
      .bx_phase          (bx_phase),
      .s_reg_wr_valid    (cmd_reg_wr_valid),
      .s_reg_rd_valid    (cmd_reg_rd_valid),
      .s_reg_addr        (cmd_reg_addr),
      .s_reg_wdata       (cmd_reg_wdata),
      .chip_id_pins      (chip_id_pins),
      .tagged_pin        (tagged_pin),
      .chip_id           (chip_id),
      .chip_tagged       (chip_tagged),
      .cfg_latency       (cfg_latency),
      .cfg_latency_eff   (cfg_latency_eff),
      .cfg_window        (cfg_window),
      .cfg_request_mode  (cfg_request_mode),
      .cfg_tree_format   (cfg_tree_format),
      .cfg_timeout       (cfg_timeout),
      .cfg_hit_cap       (cfg_hit_cap),
      .cfg_pack_hold     (cfg_pack_hold),
      .cfg_lanes         (cfg_lanes),
      .cfg_col_mask      (cfg_col_mask),
      .cfg_orbit         (cfg_orbit),
      .cfg_inj_auto      (cfg_inj_auto),
      .cfg_inj_coarse    (cfg_inj_coarse),
      .cfg_inj_fine      (cfg_inj_fine),
      .cfg_inj_width     (cfg_inj_width),
      .cfg_mon_interval  (cfg_mon_interval),
      .cfg_dsy_interval  (cfg_dsy_interval),
      .cfg_lumi_enable   (cfg_lumi_enable),
      .cfg_lumi_k        (cfg_lumi_k),
      .cfg_forward       (cfg_forward),
      .latency_written   (cfg_latency_written),
      .orbit_written     (cfg_orbit_written),
      .correction        (cfg_correction),
      .m_mon_wr_valid    (mon_wr_valid),
      .m_mon_rd_valid    (mon_rd_valid),
      .m_mon_addr        (mon_addr),
      .m_mon_wdata       (mon_wdata),
      .s_mon_rdata       (mon_rdata),
      .cw_cfg            (cw_cfg),
      .col_rvalid        (col_rvalid),
      .col_rdata         (col_rdata),
      .s_stamp_req_valid (stamp_req_valid),
      .s_stamp_req_region(stamp_req_region),
      .s_stamp_req_ready (stamp_req_ready),
      .m_stamp_rsp_valid (stamp_rsp_valid),
      .m_stamp_rsp_data  (stamp_rsp_data),
      .m_rb_valid        (rb_valid),
      .m_rb_addr         (rb_addr),
      .m_rb_data         (rb_data),
      .m_rb_ready        (rb_ready)
  );

  // ---------------------------------------------------------------------------
  // Trigger table
  // ---------------------------------------------------------------------------
  wire [ `LROC_BCNT_W-1:0] mon_bcnt;
  wire                     mon_bc_err;
  wire                     mon_desync;
  wire                     mon_gap;
  wire                     mon_inj_trig;
  wire [    CW_TRIG_W-1:0] cw_trig;
  wire [        N_COL-1:0] col_done;
  wire                     ev_valid;
  wire [  `LROC_EVD_W-1:0] ev_desc;
  wire                     ev_ready;
  wire                     ev_done;
  wire                     ev_cap_drop;
  wire                     ev_close;
  wire                     ev_mreset;
  wire                     trig_busy;
  wire                     trig_lost;
  wire                     trig_tag_err;
  wire                     trig_req_err;
  wire                     trig_timeout;
  wire [`LROC_EVCNT_W-1:0] trig_evcnt;
  wire [  `LROC_TAG_W-1:0] trig_next_tag;

  lroc_trig #(
      .N_COL(N_COL)
  ) u_trig (
      .clk_per         (clk_per),
      .rst_per         (rst_per),
      .rst_bx_per      (rst_bx_per),
      .bx_phase        (bx_phase),
      .s_trig_valid    (cmd_trig_valid),
      .s_trig_tag      (cmd_trig_tag),
      .s_trig_first    (cmd_trig_first),
      .s_req_valid     (cmd_req_valid),
      .s_req_tag       (cmd_req_tag),
      .clear           (cmd_clear),
      .ecr             (cmd_ecr),
      .inj_trig        (mon_inj_trig),
      .bcnt            (mon_bcnt),
      .bc_err          (mon_bc_err),
      .desync          (mon_desync),
      .gap             (mon_gap),
      .cfg_window      (cfg_window),
      .cfg_request_mode(cfg_request_mode),
      .cfg_timeout     (cfg_timeout),
      .col_done        (col_done),
      .cw_trig         (cw_trig),
      .m_ev_valid      (ev_valid),
      .m_ev_desc       (ev_desc),
      .m_ev_ready      (ev_ready),
      .s_ev_done       (ev_done),
      .s_cap_drop      (ev_cap_drop),
      .m_ev_close      (ev_close),
      .m_ev_mreset     (ev_mreset),
      .busy            (trig_busy),
      .trig_lost       (trig_lost),
      .tag_err         (trig_tag_err),
      .req_err         (trig_req_err),
      .timeout         (trig_timeout),
      .evcnt           (trig_evcnt),
      .next_tag        (trig_next_tag)
  );

  assign busy_o = trig_busy;

  // ---------------------------------------------------------------------------
  // Monitoring, resync and injection
  // ---------------------------------------------------------------------------
  wire [           CW_RELOAD_W-1:0] cw_reload;
  wire                              inj_pulse;
  wire [N_COL*`LROC_COL_LOSS_W-1:0] col_loss;
  wire [                 N_COL-1:0] col_stall;
  wire                              evb_marker_err;
  wire                              evb_trunc;
  wire                              svc_valid;
  wire [         `LROC_BLOCK_W-1:0] svc_block;
  wire                              svc_ready;
  wire                              lumi_ext;
  wire [                       2:0] lumi_status;
  wire [     `LROC_LH_NIBBLE_W-1:0] lumi_nibble;
  wire                              lumi_blk_valid;
  wire [         `LROC_BLOCK_W-1:0] lumi_blk_data;
  wire                              lumi_blk_ready;
  wire                              merge_locked;
  wire [           `LROC_CNT_W-1:0] merge_cnt_header;
  wire [           `LROC_CNT_W-1:0] merge_cnt_type;
  wire [           `LROC_CNT_W-1:0] merge_cnt_own;
  wire [           `LROC_CNT_W-1:0] merge_cnt_lock;
  wire [           `LROC_CNT_W-1:0] merge_cnt_full;
  wire                              cnt_clear;

  lroc_mon #(
      .N_COL(N_COL)
  ) u_mon (
      .clk_per           (clk_per),
      .rst_per           (rst_per),
      .rst_any_per       (rst_any_per),
      .bx_phase          (bx_phase),
      .bcr               (cmd_bcr),
      .inject            (cmd_inject),
      .bad_frame         (cmd_bad_frame),
      .locked            (cmd_locked),
      .tags_checked      (cmd_tags_checked),
      .chip_id           (chip_id),
      .trig_busy         (trig_busy),
      .trig_lost         (trig_lost),
      .tag_err           (trig_tag_err),
      .req_err           (trig_req_err),
      .timeout           (trig_timeout),
      .evcnt             (trig_evcnt),
      .next_tag          (trig_next_tag),
      .marker_err        (evb_marker_err),
      .trunc             (evb_trunc),
      .cfg_latency       (cfg_latency),
      .cfg_latency_eff   (cfg_latency_eff),
      .cfg_orbit         (cfg_orbit),
      .cfg_inj_auto      (cfg_inj_auto),
      .cfg_inj_coarse    (cfg_inj_coarse),
      .cfg_inj_fine      (cfg_inj_fine),
      .cfg_inj_width     (cfg_inj_width),
      .cfg_mon_interval  (cfg_mon_interval),
      .cfg_dsy_interval  (cfg_dsy_interval),
      .latency_written   (cfg_latency_written),
      .orbit_written     (cfg_orbit_written),
      .correction        (cfg_correction),
      .s_mon_wr_valid    (mon_wr_valid),
      .s_mon_rd_valid    (mon_rd_valid),
      .s_mon_addr        (mon_addr),
      .s_mon_wdata       (mon_wdata),
      .m_mon_rdata       (mon_rdata),
      .m_stamp_req_valid (stamp_req_valid),
      .m_stamp_req_region(stamp_req_region),
      .m_stamp_req_ready (stamp_req_ready),
      .s_stamp_rsp_valid (stamp_rsp_valid),
      .s_stamp_rsp_data  (stamp_rsp_data),
      .col_loss          (col_loss),
      .col_stall         (col_stall),
      .lumi_ext          (lumi_ext),
      .lumi_status       (lumi_status),
      .lumi_nibble       (lumi_nibble),
      .merge_locked      (merge_locked),
      .cnt_mrg_hdr       (merge_cnt_header),
      .cnt_mrg_type      (merge_cnt_type),
      .cnt_mrg_own       (merge_cnt_own),
      .cnt_mrg_lock      (merge_cnt_lock),
      .cnt_mrg_full      (merge_cnt_full),
      .cnt_clear         (cnt_clear),
      .bcnt              (mon_bcnt),
      .bc_err            (mon_bc_err),
      .desync            (mon_desync),
      .gap               (mon_gap),
      .inj_trig          (mon_inj_trig),
      .cw_reload         (cw_reload),
      .inj_pulse         (inj_pulse),
      .s_rb_valid        (rb_valid),
      .s_rb_addr         (rb_addr),
      .s_rb_data         (rb_data),
      .s_rb_ready        (rb_ready),
      .s_lumi_valid      (lumi_blk_valid),
      .s_lumi_block      (lumi_blk_data),
      .s_lumi_ready      (lumi_blk_ready),
      .m_svc_valid       (svc_valid),
      .m_svc_block       (svc_block),
      .m_svc_ready       (svc_ready)
  );

  // ---------------------------------------------------------------------------
  // Matrix: core columns and end-of-column FIFOs
  // ---------------------------------------------------------------------------
  wire [`LROC_CW_W-1:0] cw;

  assign cw = {cw_cfg, cw_reload, cw_trig};

  wire [                 N_COL-1:0] eoc_hit_valid;
  wire [N_COL*`LROC_HIT_WORD_W-1:0] eoc_hit_data;
  wire [                 N_COL-1:0] eoc_hit_ready;
  wire [                 N_COL-1:0] eoc_mk_valid;
  wire [  N_COL*`LROC_MARKER_W-1:0] eoc_mk_data;
  wire [                 N_COL-1:0] eoc_mk_ready;
  wire [N_COL*`LROC_COL_HITS_W-1:0] col_hits;

  genvar col;
  generate
    for (col = 0; col < N_COL; col = col + 1) begin : g_col
      wire                        hit_valid;
      wire [`LROC_HIT_WORD_W-1:0] hit_data;
      wire                        hit_ready;
      wire                        mk_valid;
      wire [  `LROC_MARKER_W-1:0] mk_data;
      wire                        mk_ready;
      wire [    `LROC_CCOL_W-1:0] col_index;

      assign col_index = col;

      lroc_ccol u_ccol (
          .clk_bx     (clk_bx),
          .rst_bx     (rst_bx),
          .rst_any_bx (rst_any_bx),
          .col_index  (col_index),
          .disc_i     (disc_i[col*`LROC_PIX_PER_COL+:`LROC_PIX_PER_COL]),
          .inj_o      (inj_o[col*`LROC_PIX_PER_COL+:`LROC_PIX_PER_COL]),
          .trim_o     (trim_o[col*`LROC_PIX_PER_COL*`LROC_TRIM_W+:`LROC_PIX_PER_COL*`LROC_TRIM_W]),
          .inj_pulse  (inj_pulse),
          .cw_i       (cw),
          .latency_eff(cfg_latency_eff),
          .col_masked (cfg_col_mask[col]),
          .m_hit_valid(hit_valid),
          .m_hit_data (hit_data),
          .m_hit_ready(hit_ready),
          .m_mk_valid (mk_valid),
          .m_mk_data  (mk_data),
          .m_mk_ready (mk_ready),
          .done       (col_done[col]),
          .loss_sum   (col_loss[col*`LROC_COL_LOSS_W+:`LROC_COL_LOSS_W]),
          .hit_sum    (col_hits[col*`LROC_COL_HITS_W+:`LROC_COL_HITS_W]),
          .stall      (col_stall[col]),
          .rvalid     (col_rvalid[col]),
          .rdata      (col_rdata[col*`LROC_RDATA_W+:`LROC_RDATA_W])
      );

      lroc_eoc u_eoc (
          .clk_bx     (clk_bx),
          .clk_per    (clk_per),
          .rst_any_bx (rst_any_bx),
          .rst_any_per(rst_any_per),
          .s_hit_valid(hit_valid),
          .s_hit_data (hit_data),
          .s_hit_ready(hit_ready),
          .s_mk_valid (mk_valid),
          .s_mk_data  (mk_data),
          .s_mk_ready (mk_ready),
          .m_hit_valid(eoc_hit_valid[col]),
          .m_hit_data (eoc_hit_data[col*`LROC_HIT_WORD_W+:`LROC_HIT_WORD_W]),
          .m_hit_ready(eoc_hit_ready[col]),
          .m_mk_valid (eoc_mk_valid[col]),
          .m_mk_data  (eoc_mk_data[col*`LROC_MARKER_W+:`LROC_MARKER_W]),
          .m_mk_ready (eoc_mk_ready[col])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Luminosity counts
  // ---------------------------------------------------------------------------
  wire                           cnt_valid;
  wire [`LROC_MATRIX_HITS_W-1:0] cnt_hits;
  wire [       `LROC_BCNT_W-1:0] cnt_bcnt;
  wire                           cnt_orbit;
  wire                           cnt_mreset;

  lroc_lumi_sum #(
      .N_COL(N_COL)
  ) u_lumi_sum (
      .clk_per      (clk_per),
      .rst_per      (rst_per),
      .rst_bx_per   (rst_bx_per),
      .bx_phase     (bx_phase),
      .col_hits     (col_hits),
      .bcnt         (mon_bcnt),
      .bcr          (cmd_bcr),
      .orbit_written(cfg_orbit_written),
      .m_cnt_valid  (cnt_valid),
      .m_cnt_hits   (cnt_hits),
      .m_cnt_bcnt   (cnt_bcnt),
      .m_cnt_orbit  (cnt_orbit),
      .m_cnt_mreset (cnt_mreset)
  );

  lroc_lumi u_lumi (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .chip_id     (chip_id),
      .cfg_enable  (cfg_lumi_enable),
      .cfg_k       (cfg_lumi_k),
      .s_cnt_valid (cnt_valid),
      .s_cnt_hits  (cnt_hits),
      .s_cnt_bcnt  (cnt_bcnt),
      .s_cnt_orbit (cnt_orbit),
      .s_cnt_mreset(cnt_mreset),
      .m_blk_valid (lumi_blk_valid),
      .m_blk_data  (lumi_blk_data),
      .m_blk_ready (lumi_blk_ready),
      .ext_count   (lumi_ext),
      .nibble      (lumi_nibble),
      .status      (lumi_status)
  );

  // ---------------------------------------------------------------------------
  // Event builder
  // ---------------------------------------------------------------------------
  wire                     block_valid;
  wire [`LROC_BLOCK_W-1:0] block_data;
  wire                     block_ready;

  lroc_evb #(
      .N_COL(N_COL)
  ) u_evb (
      .clk_per        (clk_per),
      .rst_per        (rst_per),
      .bx_phase       (bx_phase),
      .cfg_hit_cap    (cfg_hit_cap),
      .cfg_pack_hold  (cfg_pack_hold),
      .cfg_tree_format(cfg_tree_format),
      .chip_tagged    (chip_tagged),
      .chip_id        (chip_id),
      .s_ev_valid     (ev_valid),
      .s_ev_desc      (ev_desc),
      .s_ev_ready     (ev_ready),
      .m_ev_done      (ev_done),
      .m_cap_drop     (ev_cap_drop),
      .s_ev_close     (ev_close),
      .s_ev_mreset    (ev_mreset),
      .s_hit_valid    (eoc_hit_valid),
      .s_hit_data     (eoc_hit_data),
      .s_hit_ready    (eoc_hit_ready),
      .s_mk_valid     (eoc_mk_valid),
      .s_mk_data      (eoc_mk_data),
      .s_mk_ready     (eoc_mk_ready),
      .m_block_valid  (block_valid),
      .m_block_data   (block_data),
      .m_block_ready  (block_ready),
      .marker_err     (evb_marker_err),
      .trunc          (evb_trunc)
  );

  // ---------------------------------------------------------------------------
  // Merging input
  // ---------------------------------------------------------------------------
  wire                     fwd_valid;
  wire [`LROC_FRAME_W-1:0] fwd_block;
  wire                     fwd_ready;

  lroc_merge u_merge (
      .clk_per    (clk_per),
      .rst_per    (rst_per),
      .bx_phase   (bx_phase),
      .merge_i    (merge_i),
      .chip_id    (chip_id),
      .forward    (cfg_forward),
      .cnt_clear  (cnt_clear),
      .locked     (merge_locked),
      .m_fwd_valid(fwd_valid),
      .m_fwd_block(fwd_block),
      .m_fwd_ready(fwd_ready),
      .cnt_header (merge_cnt_header),
      .cnt_type   (merge_cnt_type),
      .cnt_own    (merge_cnt_own),
      .cnt_lock   (merge_cnt_lock),
      .cnt_full   (merge_cnt_full)
  );

  // ---------------------------------------------------------------------------
  // Striping and lanes
  // ---------------------------------------------------------------------------
  wire [              `LROC_LANES-1:0] stripe_valid;
  wire [`LROC_LANES*`LROC_BLOCK_W-1:0] stripe_data;
  wire [              `LROC_LANES-1:0] stripe_ready;

  lroc_stripe u_stripe (
      .clk_per      (clk_per),
      .rst_per      (rst_per),
      .cfg_lanes    (cfg_lanes),
      .s_block_valid(block_valid),
      .s_block_data (block_data),
      .s_block_ready(block_ready),
      .m_lane_valid (stripe_valid),
      .m_lane_data  (stripe_data),
      .m_lane_ready (stripe_ready)
  );

  genvar lane;
  generate
    for (lane = 0; lane < `LROC_LANES; lane = lane + 1) begin : g_lane
      wire                     lane_enable;
      wire                     lane_svc_valid;
      wire                     lane_svc_ready;
      wire                     lane_fwd_valid;
      wire [`LROC_FRAME_W-1:0] lane_fwd_block;
      wire                     lane_fwd_ready;

      // Service and forwarded blocks use lane 0 only, so the other lanes'
      // ready flags are left open.
      if (lane == 0) begin : g_svc
        assign lane_enable    = 1'b1;
        assign lane_svc_valid = svc_valid;
        assign svc_ready      = lane_svc_ready;
        assign lane_fwd_valid = fwd_valid;
        assign lane_fwd_block = fwd_block;
        assign fwd_ready      = lane_fwd_ready;
      end else begin : g_data
        assign lane_enable    = (cfg_lanes >= lane);
        assign lane_svc_valid = 1'b0;
        assign lane_fwd_valid = 1'b0;
        assign lane_fwd_block = {`LROC_FRAME_W{1'b0}};
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_svc_ready = lane_svc_ready;
        wire unused_fwd_ready = lane_fwd_ready;
        /* verilator lint_on UNUSEDSIGNAL */
      end

      lroc_lane u_lane (
          .clk_per     (clk_per),
          .rst_per     (rst_per),
          .bx_phase    (bx_phase),
          .lane_enable (lane_enable),
          .s_data_valid(stripe_valid[lane]),
          .s_data_block(stripe_data[lane*`LROC_BLOCK_W+:`LROC_BLOCK_W]),
          .s_data_ready(stripe_ready[lane]),
          .s_svc_valid (lane_svc_valid),
          .s_svc_block (svc_block),
          .s_svc_ready (lane_svc_ready),
          .s_fwd_valid (lane_fwd_valid),
          .s_fwd_block (lane_fwd_block),
          .s_fwd_ready (lane_fwd_ready),
          .lane_o      (lane_o[lane*`LROC_LANE_W+:`LROC_LANE_W])
      );
    end
  endgenerate

endmodule
