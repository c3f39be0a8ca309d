// =============================================================================
// lroc_cfg.v : global registers, register access and pixel access
// =============================================================================
`include "lroc_defs.vh"

module lroc_cfg #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                            clk_per,
    input  wire                            rst_per,
    input  wire [       `LROC_PHASE_W-1:0] bx_phase,
    input  wire                            s_reg_wr_valid,
    input  wire                            s_reg_rd_valid,
    input  wire [       `LROC_RADDR_W-1:0] s_reg_addr,
    input  wire [     `LROC_RDATA16_W-1:0] s_reg_wdata,
    input  wire [     `LROC_CHIP_ID_W-1:0] chip_id_pins,
    input  wire                            tagged_pin,
    output wire [     `LROC_CHIP_ID_W-1:0] chip_id,
    output wire                            chip_tagged,
    output wire [       `LROC_STAMP_W-1:0] cfg_latency,
    output wire [       `LROC_STAMP_W-1:0] cfg_latency_eff,
    output wire [      `LROC_WINDOW_W-1:0] cfg_window,
    output wire                            cfg_request_mode,
    output wire                            cfg_tree_format,
    output wire [     `LROC_TIMEOUT_W-1:0] cfg_timeout,
    output wire [      `LROC_HITCAP_W-1:0] cfg_hit_cap,
    output wire [   `LROC_PACK_HOLD_W-1:0] cfg_pack_hold,
    output wire [    `LROC_LANE_CNT_W-1:0] cfg_lanes,
    output wire [               N_COL-1:0] cfg_col_mask,
    output wire [        `LROC_BCNT_W-1:0] cfg_orbit,
    output wire                            cfg_inj_auto,
    output wire [  `LROC_INJ_COARSE_W-1:0] cfg_inj_coarse,
    output wire [    `LROC_INJ_FINE_W-1:0] cfg_inj_fine,
    output wire [   `LROC_INJ_WIDTH_W-1:0] cfg_inj_width,
    output wire [`LROC_MON_INTERVAL_W-1:0] cfg_mon_interval,
    output wire [`LROC_DSY_INTERVAL_W-1:0] cfg_dsy_interval,
    output wire                            cfg_lumi_enable,
    output wire [      `LROC_LUMI_K_W-1:0] cfg_lumi_k,
    output wire                            cfg_forward,
    output wire                            latency_written,
    output wire                            orbit_written,
    output wire                            correction,
    output wire                            m_mon_wr_valid,
    output wire                            m_mon_rd_valid,
    output wire [       `LROC_RADDR_W-1:0] m_mon_addr,
    output wire [     `LROC_RDATA16_W-1:0] m_mon_wdata,
    input  wire [     `LROC_RDATA16_W-1:0] s_mon_rdata,
    output wire [      `LROC_CW_CFG_W-1:0] cw_cfg,
    input  wire [               N_COL-1:0] col_rvalid,
    input  wire [ N_COL*`LROC_RDATA_W-1:0] col_rdata,
    input  wire                            s_stamp_req_valid,
    input  wire [ `LROC_REGION_ADDR_W-1:0] s_stamp_req_region,
    output wire                            s_stamp_req_ready,
    output wire                            m_stamp_rsp_valid,
    output wire [       `LROC_STAMP_W-1:0] m_stamp_rsp_data,
    output wire                            m_rb_valid,
    output wire [       `LROC_RADDR_W-1:0] m_rb_addr,
    output wire [     `LROC_RDATA16_W-1:0] m_rb_data,
    input  wire                            m_rb_ready
);

  localparam DATA_W = `LROC_RDATA16_W;
  localparam ADDR_W = `LROC_RADDR_W;
  localparam REGION_W = `LROC_REGION_ADDR_W;
  localparam CW_CFG_W = `LROC_CW_CFG_W;
  localparam CW_CFG_LSB = `LROC_CW_W - CW_CFG_W;
  localparam OP_W = `LROC_CFG_OP_W;
  localparam RDATA_W = `LROC_RDATA_W;
  localparam MASK_W = 2 * DATA_W;
  localparam INJ_DELAY_W = `LROC_INJ_FINE_W + `LROC_INJ_COARSE_W;
  localparam STRAP_W = `LROC_CHIP_ID_W + 1;
  localparam [`LROC_STAMP_W-1:0] LAT_OFFSET = `LROC_LAT_OFFSET;
  localparam [`LROC_PHASE_W-1:0] PHASE_CAPTURE = `LROC_PHASE_COL_READ;

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  wire local_wr;

  assign local_wr = s_reg_wr_valid & (s_reg_addr <= `LROC_REG_CFG_LAST);

  function wr_hit;
    input wr;
    input [ADDR_W-1:0] reg_addr;
    input [ADDR_W-1:0] addr;
    begin
      wr_hit = wr & (reg_addr == addr);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Triplicated registers
  // ---------------------------------------------------------------------------
  wire [       `LROC_STAMP_W-1:0] latency_q;
  wire [      `LROC_WINDOW_W-1:0] window_q;
  wire [        `LROC_MODE_W-1:0] mode_q;
  wire [     `LROC_TIMEOUT_W-1:0] timeout_q;
  wire [      `LROC_HITCAP_W-1:0] hit_cap_q;
  wire [   `LROC_PACK_HOLD_W-1:0] pack_hold_q;
  wire [    `LROC_LANE_CNT_W-1:0] lanes_q;
  wire [                    15:0] colmask_lo_q;
  wire [                    15:0] colmask_hi_q;
  wire [        `LROC_BCNT_W-1:0] orbit_q;
  wire                            inj_ctrl_q;
  wire [         INJ_DELAY_W-1:0] inj_delay_q;
  wire [   `LROC_INJ_WIDTH_W-1:0] inj_width_q;
  wire [`LROC_MON_INTERVAL_W-1:0] mon_interval_q;
  wire [`LROC_DSY_INTERVAL_W-1:0] dsy_interval_q;
  wire [                    15:0] pix_addr_q;
  wire [      `LROC_PIXCFG_W-1:0] pix_data_q;
  wire [                OP_W-1:0] pix_cmd_q;
  wire [        `LROC_LUMI_K_W:0] lumi_ctrl_q;
  wire                            merge_q;
  wire [             STRAP_W-1:0] strap_q;
  wire [     `LROC_CHIP_ID_W-1:0] chip_id_q;
  wire [                    20:0] corrected;

  lroc_tmr #(
      .WIDTH      (`LROC_STAMP_W),
      .RESET_VALUE(`LROC_LATENCY_RESET)
  ) u_latency (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_LATENCY)),
      .wr_data  (s_reg_wdata[`LROC_STAMP_W-1:0]),
      .q        (latency_q),
      .corrected(corrected[0])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_WINDOW_W),
      .RESET_VALUE(2'd0)
  ) u_window (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_WINDOW)),
      .wr_data  (s_reg_wdata[1:0]),
      .q        (window_q),
      .corrected(corrected[1])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_MODE_W),
      .RESET_VALUE(2'd0)
  ) u_mode (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_MODE)),
      .wr_data  (s_reg_wdata[`LROC_MODE_W-1:0]),
      .q        (mode_q),
      .corrected(corrected[2])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_TIMEOUT_W),
      .RESET_VALUE(`LROC_TIMEOUT_RESET)
  ) u_timeout (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_TIMEOUT)),
      .wr_data  (s_reg_wdata),
      .q        (timeout_q),
      .corrected(corrected[3])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_HITCAP_W),
      .RESET_VALUE(`LROC_HIT_CAP_RESET)
  ) u_hit_cap (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_HIT_CAP)),
      .wr_data  (s_reg_wdata[`LROC_HITCAP_W-1:0]),
      .q        (hit_cap_q),
      .corrected(corrected[4])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_PACK_HOLD_W),
      .RESET_VALUE(`LROC_PACK_HOLD_RESET)
  ) u_pack_hold (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_PACK_HOLD)),
      .wr_data  (s_reg_wdata[7:0]),
      .q        (pack_hold_q),
      .corrected(corrected[5])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_LANE_CNT_W),
      .RESET_VALUE(2'd0)
  ) u_lanes (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_LANES)),
      .wr_data  (s_reg_wdata[1:0]),
      .q        (lanes_q),
      .corrected(corrected[6])
  );

  lroc_tmr #(
      .WIDTH      (16),
      .RESET_VALUE(16'd0)
  ) u_colmask_lo (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_COLMASK_LO)),
      .wr_data  (s_reg_wdata),
      .q        (colmask_lo_q),
      .corrected(corrected[7])
  );

  lroc_tmr #(
      .WIDTH      (16),
      .RESET_VALUE(16'd0)
  ) u_colmask_hi (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_COLMASK_HI)),
      .wr_data  (s_reg_wdata),
      .q        (colmask_hi_q),
      .corrected(corrected[8])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_BCNT_W),
      .RESET_VALUE(`LROC_ORBIT_RESET)
  ) u_orbit (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_ORBIT)),
      .wr_data  (s_reg_wdata[`LROC_BCNT_W-1:0]),
      .q        (orbit_q),
      .corrected(corrected[9])
  );

  lroc_tmr #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_inj_ctrl (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_INJ_CTRL)),
      .wr_data  (s_reg_wdata[0]),
      .q        (inj_ctrl_q),
      .corrected(corrected[10])
  );

  // fine phase in 12:9, coarse delay in 8:0
  lroc_tmr #(
      .WIDTH      (INJ_DELAY_W),
      .RESET_VALUE(13'd0)
  ) u_inj_delay (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_INJ_DELAY)),
      .wr_data  ({s_reg_wdata[15:12], s_reg_wdata[8:0]}),
      .q        (inj_delay_q),
      .corrected(corrected[11])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_INJ_WIDTH_W),
      .RESET_VALUE(8'd0)
  ) u_inj_width (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_INJ_WIDTH)),
      .wr_data  (s_reg_wdata[7:0]),
      .q        (inj_width_q),
      .corrected(corrected[12])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_MON_INTERVAL_W),
      .RESET_VALUE(16'd0)
  ) u_mon_interval (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_MON_INTERVAL)),
      .wr_data  (s_reg_wdata),
      .q        (mon_interval_q),
      .corrected(corrected[13])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_DSY_INTERVAL_W),
      .RESET_VALUE(`LROC_DSY_RESET)
  ) u_dsy_interval (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_DSY_INTERVAL)),
      .wr_data  (s_reg_wdata),
      .q        (dsy_interval_q),
      .corrected(corrected[14])
  );

  lroc_tmr #(
      .WIDTH      (16),
      .RESET_VALUE(16'd0)
  ) u_pix_addr (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_PIX_ADDR)),
      .wr_data  (s_reg_wdata),
      .q        (pix_addr_q),
      .corrected(corrected[15])
  );

  lroc_tmr #(
      .WIDTH      (`LROC_PIXCFG_W),
      .RESET_VALUE(7'd0)
  ) u_pix_data (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_PIX_DATA)),
      .wr_data  (s_reg_wdata[`LROC_PIXCFG_W-1:0]),
      .q        (pix_data_q),
      .corrected(corrected[16])
  );

  lroc_tmr #(
      .WIDTH      (OP_W),
      .RESET_VALUE(3'd0)
  ) u_pix_cmd (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_PIX_CMD)),
      .wr_data  (s_reg_wdata[OP_W-1:0]),
      .q        (pix_cmd_q),
      .corrected(corrected[17])
  );

  // k in bits 4:1, enable in bit 0
  lroc_tmr #(
      .WIDTH      (`LROC_LUMI_K_W + 1),
      .RESET_VALUE(5'd0)
  ) u_lumi_ctrl (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_LUMI_CTRL)),
      .wr_data  ({s_reg_wdata[`LROC_LUMI_K], s_reg_wdata[`LROC_LUMI_EN]}),
      .q        (lumi_ctrl_q),
      .corrected(corrected[18])
  );

  // The chip ID and the tagged strap have no reset value. They are written
  // from the synchronized strap pins in every cycle of a periphery reset and
  // keep the value of the last one, so a pin change after the reset has no
  // effect. The strap is voted bit by bit like the ID, and its corrections
  // count with the ID's.
  wire chip_id_corrected;
  wire tagged_corrected;
  wire tagged_q;

  lroc_tmr #(
      .WIDTH      (`LROC_CHIP_ID_W),
      .RESET_VALUE(4'd0)
  ) u_chip_id (
      .clk      (clk_per),
      .rst      (1'b0),
      .wr_en    (rst_per),
      .wr_data  (chip_id_pins),
      .q        (chip_id_q),
      .corrected(chip_id_corrected)
  );

  lroc_tmr #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_tagged (
      .clk      (clk_per),
      .rst      (1'b0),
      .wr_en    (rst_per),
      .wr_data  (tagged_pin),
      .q        (tagged_q),
      .corrected(tagged_corrected)
  );

  assign corrected[19] = chip_id_corrected | tagged_corrected;
  assign strap_q = {tagged_q, chip_id_q};

  lroc_tmr #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_merge (
      .clk      (clk_per),
      .rst      (rst_per),
      .wr_en    (wr_hit(local_wr, s_reg_addr, `LROC_REG_MERGE)),
      .wr_data  (s_reg_wdata[`LROC_MERGE_FORWARD]),
      .q        (merge_q),
      .corrected(corrected[20])
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // The layout build has fewer columns than mask bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MASK_W-1:0] col_mask_all;
  /* verilator lint_on UNUSEDSIGNAL */

  assign col_mask_all = {colmask_hi_q, colmask_lo_q};

  assign cfg_latency = latency_q;
  assign cfg_window = window_q;
  assign cfg_request_mode = mode_q[`LROC_MODE_REQUEST];
  assign cfg_tree_format = mode_q[`LROC_MODE_TREE];
  assign cfg_timeout = timeout_q;
  assign cfg_hit_cap = hit_cap_q;
  assign cfg_pack_hold = pack_hold_q;
  assign cfg_lanes = lanes_q;
  assign cfg_col_mask = col_mask_all[N_COL-1:0];
  assign cfg_orbit = orbit_q;
  assign cfg_inj_auto = inj_ctrl_q;
  assign cfg_inj_coarse = inj_delay_q[8:0];
  assign cfg_inj_fine = inj_delay_q[12:9];
  assign cfg_inj_width = inj_width_q;
  assign cfg_mon_interval = mon_interval_q;
  assign cfg_dsy_interval = dsy_interval_q;
  assign cfg_lumi_enable = lumi_ctrl_q[0];
  assign chip_id = chip_id_q;
  assign chip_tagged = tagged_q;
  // forwarding acts only on a tagged chip
  assign cfg_forward = merge_q & tagged_q;
  assign cfg_lumi_k       = (lumi_ctrl_q[`LROC_LUMI_K_W:1] < `LROC_LUMI_K_MIN) ? `LROC_LUMI_K_MIN :
                            lumi_ctrl_q[`LROC_LUMI_K_W:1];

  assign latency_written = wr_hit(local_wr, s_reg_addr, `LROC_REG_LATENCY);
  assign orbit_written = wr_hit(local_wr, s_reg_addr, `LROC_REG_ORBIT);

  reg correction_reg;

  always @(posedge clk_per) begin
    if (rst_per) correction_reg <= 1'b0;
    else correction_reg <= |corrected;
  end

  assign correction = correction_reg;

  // The effective latency fans out to every core column, so its adder ends
  // at a flop. A write lands mid-crossing, well before the columns sample it.
  reg [`LROC_STAMP_W-1:0] latency_eff_reg;

  always @(posedge clk_per) begin
    if (rst_per) latency_eff_reg <= `LROC_LATENCY_RESET + LAT_OFFSET;
    else latency_eff_reg <= latency_q + LAT_OFFSET;
  end

  assign cfg_latency_eff = latency_eff_reg;

  // ---------------------------------------------------------------------------
  // Monitoring registers
  // ---------------------------------------------------------------------------
  wire mon_access;
  wire chip_id_access;

  assign mon_access     = (s_reg_addr > `LROC_REG_CFG_LAST);
  assign chip_id_access = (s_reg_addr == `LROC_REG_CHIP_ID);
  assign m_mon_wr_valid = s_reg_wr_valid & mon_access;
  assign m_mon_rd_valid = s_reg_rd_valid & mon_access;
  assign m_mon_addr     = s_reg_addr;
  assign m_mon_wdata    = s_reg_wdata;

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  reg [RDATA_W-1:0] pix_rdata_reg;
  reg [ DATA_W-1:0] local_rdata;

  always @* begin
    case (s_reg_addr)
      `LROC_REG_ID: local_rdata = `LROC_CHIP_ID;
      `LROC_REG_LATENCY: local_rdata = {{(DATA_W - `LROC_STAMP_W) {1'b0}}, latency_q};
      `LROC_REG_WINDOW: local_rdata = {{(DATA_W - 2) {1'b0}}, window_q};
      `LROC_REG_MODE: local_rdata = {{(DATA_W - `LROC_MODE_W) {1'b0}}, mode_q};
      `LROC_REG_TIMEOUT: local_rdata = timeout_q;
      `LROC_REG_HIT_CAP: local_rdata = {{(DATA_W - `LROC_HITCAP_W) {1'b0}}, hit_cap_q};
      `LROC_REG_PACK_HOLD: local_rdata = {{(DATA_W - 8) {1'b0}}, pack_hold_q};
      `LROC_REG_LANES: local_rdata = {{(DATA_W - 2) {1'b0}}, lanes_q};
      `LROC_REG_COLMASK_LO: local_rdata = colmask_lo_q;
      `LROC_REG_COLMASK_HI: local_rdata = colmask_hi_q;
      `LROC_REG_ORBIT: local_rdata = {{(DATA_W - `LROC_BCNT_W) {1'b0}}, orbit_q};
      `LROC_REG_INJ_CTRL: local_rdata = {{(DATA_W - 1) {1'b0}}, inj_ctrl_q};
      `LROC_REG_INJ_DELAY: local_rdata = {inj_delay_q[12:9], 3'd0, inj_delay_q[8:0]};
      `LROC_REG_INJ_WIDTH: local_rdata = {{(DATA_W - 8) {1'b0}}, inj_width_q};
      `LROC_REG_MON_INTERVAL: local_rdata = mon_interval_q;
      `LROC_REG_DSY_INTERVAL: local_rdata = dsy_interval_q;
      `LROC_REG_PIX_ADDR: local_rdata = pix_addr_q;
      `LROC_REG_PIX_DATA: local_rdata = {{(DATA_W - `LROC_PIXCFG_W) {1'b0}}, pix_data_q};
      `LROC_REG_PIX_CMD: local_rdata = {{(DATA_W - OP_W) {1'b0}}, pix_cmd_q};
      `LROC_REG_PIX_RDATA: local_rdata = {{(DATA_W - RDATA_W) {1'b0}}, pix_rdata_reg};
      `LROC_REG_LUMI_CTRL:
      local_rdata = {
        {(DATA_W - `LROC_LUMI_CTRL_W) {1'b0}}, lumi_ctrl_q[`LROC_LUMI_K_W:1], 3'd0, lumi_ctrl_q[0]
      };
      `LROC_REG_MERGE: local_rdata = {{(DATA_W - 1) {1'b0}}, merge_q};
      `LROC_REG_CHIP_ID: local_rdata = {{(DATA_W - STRAP_W) {1'b0}}, strap_q};
      default: local_rdata = {DATA_W{1'b0}};
    endcase
  end

  // Local data is taken with the read pulse, monitoring data one cycle later,
  // so every register block leaves two cycles after its read.
  reg              rd_pend_reg;
  reg              rd_mon_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [DATA_W-1:0] rd_local_reg;
  reg              rb_valid_reg;
  reg [ADDR_W-1:0] rb_addr_reg;
  reg [DATA_W-1:0] rb_data_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      rd_pend_reg  <= 1'b0;
      rd_mon_reg   <= 1'b0;
      rd_addr_reg  <= {ADDR_W{1'b0}};
      rd_local_reg <= {DATA_W{1'b0}};
      rb_valid_reg <= 1'b0;
      rb_addr_reg  <= {ADDR_W{1'b0}};
      rb_data_reg  <= {DATA_W{1'b0}};
    end else begin
      rd_pend_reg  <= s_reg_rd_valid;
      rb_valid_reg <= rd_pend_reg;
      if (s_reg_rd_valid) begin
        rd_mon_reg   <= mon_access & ~chip_id_access;
        rd_addr_reg  <= s_reg_addr;
        rd_local_reg <= local_rdata;
      end
      if (rd_pend_reg) begin
        rb_addr_reg <= rd_addr_reg;
        rb_data_reg <= rd_mon_reg ? s_mon_rdata : rd_local_reg;
      end
    end
  end

  // A read that finds the register block queue full is not answered, so the
  // request is offered for one cycle only and ready is not waited for.
  wire unused_rb_ready;

  assign unused_rb_ready = m_rb_ready;
  assign m_rb_valid      = rb_valid_reg;
  assign m_rb_addr       = rb_addr_reg;
  assign m_rb_data       = rb_data_reg;

  // ---------------------------------------------------------------------------
  // Column path
  // ---------------------------------------------------------------------------
  // One access per crossing goes into the control word at the end of phase 8.
  // Each access is followed for two more crossings, so that read data from
  // the column is taken in phase 0 of the second crossing after it.
  reg                     pix_go_reg;
  reg  [        OP_W-1:0] access_op_reg     [0:2];
  reg                     access_check_reg  [0:2];
  reg  [`LROC_CCOL_W-1:0] access_ccol_reg   [0:2];
  reg  [    CW_CFG_W-1:0] cw_cfg_reg;
  // The trigger and reload fields of the full word belong to other units.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  `LROC_CW_W-1:0] cw_word;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        OP_W-1:0] access_op_next;
  reg                     access_check_next;
  reg  [`LROC_CCOL_W-1:0] access_ccol_next;
  wire                    pix_cmd_written;
  wire                    pix_op_valid;
  wire                    pix_busy;
  wire                    stamp_take;

  assign pix_cmd_written = wr_hit(local_wr, s_reg_addr, `LROC_REG_PIX_CMD);
  assign pix_op_valid    = (s_reg_wdata[OP_W-1:0] >= `LROC_CFG_WR_PIXEL) &
                           (s_reg_wdata[OP_W-1:0] <= `LROC_CFG_RD_STAMP);

  // a pixel access is in progress until its read data is stored
  assign pix_busy = pix_go_reg |
                    ((access_op_reg[0] != `LROC_CFG_NONE) & ~access_check_reg[0]) |
                    ((access_op_reg[1] != `LROC_CFG_NONE) & ~access_check_reg[1]) |
                    ((access_op_reg[2] != `LROC_CFG_NONE) & ~access_check_reg[2]);

  assign s_stamp_req_ready = (bx_phase == `LROC_PHASE_CW) & ~pix_busy & ~rst_per;
  assign stamp_take = s_stamp_req_valid & s_stamp_req_ready;

  always @* begin
    cw_word           = {`LROC_CW_W{1'b0}};
    access_op_next    = `LROC_CFG_NONE;
    access_check_next = 1'b0;
    access_ccol_next  = {`LROC_CCOL_W{1'b0}};
    if (pix_go_reg) begin
      cw_word[`LROC_CW_CFG_OP]   = pix_cmd_q;
      cw_word[`LROC_CW_CFG_CCOL] = pix_addr_q[15:11];
      cw_word[`LROC_CW_CFG_RROW] = pix_addr_q[10:4];
      cw_word[`LROC_CW_CFG_RCOL] = pix_addr_q[3:2];
      cw_word[`LROC_CW_CFG_PIX]  = pix_addr_q[1:0];
      cw_word[`LROC_CW_CFG_DATA] = pix_data_q;
      access_op_next             = pix_cmd_q;
      access_ccol_next           = pix_addr_q[15:11];
    end else if (stamp_take) begin
      cw_word[`LROC_CW_CFG_OP] = `LROC_CFG_RD_STAMP;
      cw_word[`LROC_CW_CFG_CCOL] = s_stamp_req_region[REGION_W-1-:`LROC_CCOL_W];
      cw_word[`LROC_CW_CFG_RROW] = s_stamp_req_region[`LROC_RCOL_W+:`LROC_RROW_W];
      cw_word[`LROC_CW_CFG_RCOL] = s_stamp_req_region[`LROC_RCOL_W-1:0];
      access_op_next = `LROC_CFG_RD_STAMP;
      access_check_next = 1'b1;
      access_ccol_next = s_stamp_req_region[REGION_W-1-:`LROC_CCOL_W];
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      pix_go_reg          <= 1'b0;
      cw_cfg_reg          <= {CW_CFG_W{1'b0}};
      access_op_reg[0]    <= `LROC_CFG_NONE;
      access_op_reg[1]    <= `LROC_CFG_NONE;
      access_op_reg[2]    <= `LROC_CFG_NONE;
      access_check_reg[0] <= 1'b0;
      access_check_reg[1] <= 1'b0;
      access_check_reg[2] <= 1'b0;
      access_ccol_reg[0]  <= {`LROC_CCOL_W{1'b0}};
      access_ccol_reg[1]  <= {`LROC_CCOL_W{1'b0}};
      access_ccol_reg[2]  <= {`LROC_CCOL_W{1'b0}};
    end else begin
      if (pix_cmd_written && pix_op_valid) pix_go_reg <= 1'b1;
      else if (bx_phase == `LROC_PHASE_CW) pix_go_reg <= 1'b0;

      if (bx_phase == `LROC_PHASE_CW) begin
        cw_cfg_reg          <= cw_word[`LROC_CW_W-1:CW_CFG_LSB];
        access_op_reg[0]    <= access_op_next;
        access_check_reg[0] <= access_check_next;
        access_ccol_reg[0]  <= access_ccol_next;
      end

      if (bx_phase == `LROC_PHASE_LAST) begin
        access_op_reg[1] <= access_op_reg[0];
        access_check_reg[1] <= access_check_reg[0];
        access_ccol_reg[1] <= access_ccol_reg[0];
        access_op_reg[2] <= access_op_reg[1];
        access_check_reg[2] <= access_check_reg[1];
        access_ccol_reg[2] <= access_ccol_reg[1];
      end
    end
  end

  assign cw_cfg = cw_cfg_reg;

  // ---------------------------------------------------------------------------
  // Read data from the column
  // ---------------------------------------------------------------------------
  reg     [      RDATA_W-1:0] col_sel_rdata;
  reg                         stamp_rsp_valid_reg;
  reg     [`LROC_STAMP_W-1:0] stamp_rsp_data_reg;
  wire                        capture;

  integer                     col;
  always @* begin
    col_sel_rdata = {RDATA_W{1'b0}};
    for (col = 0; col < N_COL; col = col + 1) begin
      if ((access_ccol_reg[2] == col[`LROC_CCOL_W-1:0]) && col_rvalid[col])
        col_sel_rdata = col_rdata[col*RDATA_W+:RDATA_W];
    end
  end

  assign capture = (bx_phase == PHASE_CAPTURE);

  always @(posedge clk_per) begin
    if (rst_per) begin
      pix_rdata_reg       <= {RDATA_W{1'b0}};
      stamp_rsp_valid_reg <= 1'b0;
      stamp_rsp_data_reg  <= {`LROC_STAMP_W{1'b0}};
    end else begin
      stamp_rsp_valid_reg <= capture & access_check_reg[2];
      if (capture && access_check_reg[2]) stamp_rsp_data_reg <= col_sel_rdata[`LROC_STAMP_W-1:0];
      if (capture && !access_check_reg[2]) begin
        if (access_op_reg[2] == `LROC_CFG_RD_PIXEL)
          pix_rdata_reg <= {{(RDATA_W - `LROC_PIXCFG_W) {1'b0}}, col_sel_rdata[`LROC_PIXCFG_W-1:0]};
        else if (access_op_reg[2] == `LROC_CFG_RD_STAMP) pix_rdata_reg <= col_sel_rdata;
      end
    end
  end

  assign m_stamp_rsp_valid = stamp_rsp_valid_reg;
  assign m_stamp_rsp_data  = stamp_rsp_data_reg;

endmodule
