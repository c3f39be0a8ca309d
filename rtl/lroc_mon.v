// =============================================================================
// lroc_mon.v : monitoring, bunch count, stamps, injection, service blocks
// =============================================================================
`include "lroc_defs.vh"

module lroc_mon #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                              clk_per,
    input  wire                              rst_per,
    input  wire                              rst_any_per,
    input  wire [         `LROC_PHASE_W-1:0] bx_phase,
    input  wire                              bcr,
    input  wire                              inject,
    input  wire                              bad_frame,
    input  wire                              locked,
    input  wire                              tags_checked,
    input  wire [       `LROC_CHIP_ID_W-1:0] chip_id,
    input  wire                              trig_busy,
    input  wire                              trig_lost,
    input  wire                              tag_err,
    input  wire                              req_err,
    input  wire                              timeout,
    input  wire [         `LROC_EVCNT_W-1:0] evcnt,
    input  wire [           `LROC_TAG_W-1:0] next_tag,
    input  wire                              marker_err,
    input  wire                              trunc,
    input  wire [         `LROC_STAMP_W-1:0] cfg_latency,
    input  wire [         `LROC_STAMP_W-1:0] cfg_latency_eff,
    input  wire [          `LROC_BCNT_W-1:0] cfg_orbit,
    input  wire                              cfg_inj_auto,
    input  wire [    `LROC_INJ_COARSE_W-1:0] cfg_inj_coarse,
    input  wire [      `LROC_INJ_FINE_W-1:0] cfg_inj_fine,
    input  wire [     `LROC_INJ_WIDTH_W-1:0] cfg_inj_width,
    input  wire [  `LROC_MON_INTERVAL_W-1:0] cfg_mon_interval,
    input  wire [  `LROC_DSY_INTERVAL_W-1:0] cfg_dsy_interval,
    input  wire                              latency_written,
    input  wire                              orbit_written,
    input  wire                              correction,
    input  wire                              s_mon_wr_valid,
    input  wire                              s_mon_rd_valid,
    input  wire [         `LROC_RADDR_W-1:0] s_mon_addr,
    input  wire [       `LROC_RDATA16_W-1:0] s_mon_wdata,
    output wire [       `LROC_RDATA16_W-1:0] m_mon_rdata,
    output wire                              m_stamp_req_valid,
    output wire [   `LROC_REGION_ADDR_W-1:0] m_stamp_req_region,
    input  wire                              m_stamp_req_ready,
    input  wire                              s_stamp_rsp_valid,
    input  wire [         `LROC_STAMP_W-1:0] s_stamp_rsp_data,
    input  wire [N_COL*`LROC_COL_LOSS_W-1:0] col_loss,
    input  wire [                 N_COL-1:0] col_stall,
    input  wire                              lumi_ext,
    input  wire [                       2:0] lumi_status,
    input  wire [     `LROC_LH_NIBBLE_W-1:0] lumi_nibble,
    input  wire                              merge_locked,
    input  wire [           `LROC_CNT_W-1:0] cnt_mrg_hdr,
    input  wire [           `LROC_CNT_W-1:0] cnt_mrg_type,
    input  wire [           `LROC_CNT_W-1:0] cnt_mrg_own,
    input  wire [           `LROC_CNT_W-1:0] cnt_mrg_lock,
    input  wire [           `LROC_CNT_W-1:0] cnt_mrg_full,
    output wire                              cnt_clear,
    output wire [          `LROC_BCNT_W-1:0] bcnt,
    output wire                              bc_err,
    output wire                              desync,
    output wire                              gap,
    output wire                              inj_trig,
    output wire [     `LROC_CW_RELOAD_W-1:0] cw_reload,
    output wire                              inj_pulse,
    input  wire                              s_rb_valid,
    input  wire [         `LROC_RADDR_W-1:0] s_rb_addr,
    input  wire [       `LROC_RDATA16_W-1:0] s_rb_data,
    output wire                              s_rb_ready,
    input  wire                              s_lumi_valid,
    input  wire [         `LROC_BLOCK_W-1:0] s_lumi_block,
    output wire                              s_lumi_ready,
    output wire                              m_svc_valid,
    output wire [         `LROC_BLOCK_W-1:0] m_svc_block,
    input  wire                              m_svc_ready
);

  localparam DATA_W = `LROC_RDATA16_W;
  localparam ADDR_W = `LROC_RADDR_W;
  localparam CNT_W = `LROC_CNT_W;
  // Crossing-level inputs (busy, stall, column losses) are clk_bx flops or
  // follow them, so they are taken once per crossing.
  localparam [`LROC_PHASE_W-1:0] PHASE_SAMPLE = `LROC_PHASE_COL_COUNT;

  // ---------------------------------------------------------------------------
  // Bunch counter
  // ---------------------------------------------------------------------------
  wire [`LROC_BCNT_W-1:0] bcnt_now;
  wire                    bc_checked;

  lroc_mon_bunch u_bunch (
      .clk_per      (clk_per),
      .rst_per      (rst_per),
      .bx_phase     (bx_phase),
      .bcr          (bcr),
      .cfg_orbit    (cfg_orbit),
      .orbit_written(orbit_written),
      .bcnt         (bcnt),
      .bcnt_now     (bcnt_now),
      .bc_err       (bc_err),
      .bc_checked   (bc_checked)
  );

  // ---------------------------------------------------------------------------
  // Stamps, reload, gap and desync
  // ---------------------------------------------------------------------------
  wire mismatch;
  wire stamps_valid;

  lroc_mon_stamp #(
      .N_COL(N_COL)
  ) u_stamp (
      .clk_per           (clk_per),
      .rst_per           (rst_per),
      .rst_any_per       (rst_any_per),
      .bx_phase          (bx_phase),
      .bcr               (bcr),
      .latency_written   (latency_written),
      .cfg_latency_eff   (cfg_latency_eff),
      .cfg_dsy_interval  (cfg_dsy_interval),
      .m_stamp_req_valid (m_stamp_req_valid),
      .m_stamp_req_region(m_stamp_req_region),
      .m_stamp_req_ready (m_stamp_req_ready),
      .s_stamp_rsp_valid (s_stamp_rsp_valid),
      .s_stamp_rsp_data  (s_stamp_rsp_data),
      .cw_reload         (cw_reload),
      .gap               (gap),
      .desync            (desync),
      .mismatch          (mismatch),
      .stamps_valid      (stamps_valid)
  );

  // ---------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------
  lroc_mon_inj u_inj (
      .clk_per       (clk_per),
      .rst_per       (rst_per),
      .bx_phase      (bx_phase),
      .inject        (inject),
      .cfg_inj_auto  (cfg_inj_auto),
      .cfg_inj_coarse(cfg_inj_coarse),
      .cfg_inj_fine  (cfg_inj_fine),
      .cfg_inj_width (cfg_inj_width),
      .cfg_latency   (cfg_latency),
      .inj_pulse     (inj_pulse),
      .inj_trig      (inj_trig)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  wire [`LROC_CNT_EVENTS-1:0] events;
  wire                        sample;
  wire                        clear;
  wire [           CNT_W-1:0] rd_count;
  wire [          ADDR_W-1:0] block_addr;
  wire [           CNT_W-1:0] block_count;

  assign sample = (bx_phase == PHASE_SAMPLE);
  assign clear = s_mon_wr_valid & (s_mon_addr == `LROC_REG_CNT_CLEAR) & s_mon_wdata[0];
  assign cnt_clear = clear;

  // in register order from CNT_FRAMES
  assign events = {
    trunc,
    marker_err,
    sample & (|col_stall),
    timeout,
    req_err,
    correction,
    sample & trig_busy,
    mismatch,
    bc_err,
    tag_err,
    trig_lost,
    bad_frame
  };

  lroc_mon_cnt #(
      .N_COL(N_COL)
  ) u_cnt (
      .clk_per    (clk_per),
      .rst_per    (rst_per),
      .clear      (clear),
      .events     (events),
      .lumi_ext   (lumi_ext),
      .loss_sample(sample),
      .col_loss   (col_loss),
      .rd_addr    (s_mon_addr),
      .rd_value   (rd_count),
      .block_addr (block_addr),
      .block_value(block_count)
  );

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  wire [DATA_W-1:0] status;
  reg  [DATA_W-1:0] rdata_next;
  reg  [DATA_W-1:0] rdata_reg;

  assign status = {
    {(DATA_W - 7) {1'b0}},
    merge_locked,
    tags_checked,
    bc_checked,
    stamps_valid,
    desync,
    trig_busy,
    locked
  };

  always @* begin
    case (s_mon_addr)
      `LROC_REG_STATUS:       rdata_next = status;
      `LROC_REG_EVCNT_LO:     rdata_next = evcnt[15:0];
      `LROC_REG_EVCNT_HI:     rdata_next = evcnt[31:16];
      `LROC_REG_BCNT:         rdata_next = {{(DATA_W - `LROC_BCNT_W) {1'b0}}, bcnt_now};
      `LROC_REG_NEXT_TAG:     rdata_next = {{(DATA_W - `LROC_TAG_W) {1'b0}}, next_tag};
      `LROC_REG_LUMI_STATUS:  rdata_next = {{(DATA_W - 3) {1'b0}}, lumi_status};
      `LROC_REG_LUMI_NIBBLE:  rdata_next = lumi_nibble;
      `LROC_REG_CNT_MRG_HDR:  rdata_next = cnt_mrg_hdr;
      `LROC_REG_CNT_MRG_TYPE: rdata_next = cnt_mrg_type;
      `LROC_REG_CNT_MRG_OWN:  rdata_next = cnt_mrg_own;
      `LROC_REG_CNT_MRG_LOCK: rdata_next = cnt_mrg_lock;
      `LROC_REG_CNT_MRG_FULL: rdata_next = cnt_mrg_full;
      default:                rdata_next = rd_count;
    endcase
  end

  always @(posedge clk_per) begin
    if (rst_per) rdata_reg <= {DATA_W{1'b0}};
    else if (s_mon_rd_valid) rdata_reg <= rdata_next;
  end

  assign m_mon_rdata = rdata_reg;

  // ---------------------------------------------------------------------------
  // Service stream
  // ---------------------------------------------------------------------------
  lroc_mon_svc #(
      .N_COL(N_COL)
  ) u_svc (
      .clk_per         (clk_per),
      .rst_per         (rst_per),
      .bx_phase        (bx_phase),
      .cfg_mon_interval(cfg_mon_interval),
      .status          (status),
      .chip_id         (chip_id),
      .bcnt_now        (bcnt_now),
      .cnt_addr        (block_addr),
      .cnt_value       (block_count),
      .s_rb_valid      (s_rb_valid),
      .s_rb_addr       (s_rb_addr),
      .s_rb_data       (s_rb_data),
      .s_rb_ready      (s_rb_ready),
      .s_lumi_valid    (s_lumi_valid),
      .s_lumi_block    (s_lumi_block),
      .s_lumi_ready    (s_lumi_ready),
      .m_svc_valid     (m_svc_valid),
      .m_svc_block     (m_svc_block),
      .m_svc_ready     (m_svc_ready)
  );

  // Only bit 0 of a CNT_CLEAR write has a meaning.
  wire unused_wdata;

  assign unused_wdata = |s_mon_wdata[DATA_W-1:1];

endmodule
