// =============================================================================
// lroc_evb_pack_eqtop.sv : packer with a forced first reset
// =============================================================================
`include "lroc_defs.vh"

module lroc_evb_pack_eqtop (
    input  wire                         clk_per,
    input  wire                         rst_in,
    input  wire [    `LROC_PHASE_W-1:0] bx_phase,
    input  wire [`LROC_PACK_HOLD_W-1:0] cfg_pack_hold,
    input  wire                         chip_tagged,
    input  wire [  `LROC_CHIP_ID_W-1:0] chip_id,
    input  wire                         s_item_valid,
    input  wire [    `LROC_PITEM_W-1:0] s_item_data,
    output wire                         s_item_ready,
    output wire                         m_block_valid,
    output wire [    `LROC_BLOCK_W-1:0] m_block_shown,
    input  wire                         m_block_ready,
    input  wire                         trailer_mreset,
    output wire                         ev_done,
    output wire                         hdr_open
);

  // The reset is asserted in the first cycle. The queue RAM is not reset, so
  // its data is compared only while it is valid.
  reg                      started_reg = 1'b0;
  wire [`LROC_BLOCK_W-1:0] m_block_data;

  always @(posedge clk_per) started_reg <= 1'b1;

  lroc_evb_pack u_pack (
      .clk_per       (clk_per),
      .rst_per       (rst_in | ~started_reg),
      .bx_phase      (bx_phase),
      .cfg_pack_hold (cfg_pack_hold),
      .chip_tagged   (chip_tagged),
      .chip_id       (chip_id),
      .s_item_valid  (s_item_valid),
      .s_item_data   (s_item_data),
      .s_item_ready  (s_item_ready),
      .m_block_valid (m_block_valid),
      .m_block_data  (m_block_data),
      .m_block_ready (m_block_ready),
      .trailer_mreset(trailer_mreset),
      .ev_done       (ev_done),
      .hdr_open      (hdr_open)
  );

  assign m_block_shown = m_block_valid ? m_block_data : {`LROC_BLOCK_W{1'b0}};

endmodule
