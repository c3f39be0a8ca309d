// =============================================================================
// lroc_cmd_eqtop.sv : command decoder with a crossing-aligned reset
// =============================================================================
`include "lroc_defs.vh"

module lroc_cmd_eqtop (
    input  wire                       clk_per,
    input  wire                       rst_in,
    input  wire [  `LROC_PHASE_W-1:0] phase_start,
    input  wire [    `LROC_CMD_W-1:0] cmd_i,
    input  wire [`LROC_CHIP_ID_W-1:0] chip_id,
    output wire                       locked,
    output wire                       bad_frame,
    output wire                       m_trig_valid,
    output wire [    `LROC_TAG_W-1:0] m_trig_tag,
    output wire                       m_trig_first,
    output wire                       tags_checked,
    output wire                       m_req_valid,
    output wire [    `LROC_TAG_W-1:0] m_req_tag,
    output wire                       clear,
    output wire                       bcr,
    output wire                       ecr,
    output wire                       inject,
    output wire                       m_reg_wr_valid,
    output wire                       m_reg_rd_valid,
    output wire [  `LROC_RADDR_W-1:0] m_reg_addr,
    output wire [`LROC_RDATA16_W-1:0] m_reg_wdata
);

  localparam [`LROC_PHASE_W-1:0] PH_LAST = `LROC_PHASE_LAST;
  localparam [`LROC_PHASE_W-1:0] PH_ONE = 1;

  // The phase starts at any count and then runs 0 to 9. The periphery reset
  // changes only at a crossing edge and is asserted in the first crossing,
  // as the reset unit guarantees.
  reg                      started_reg = 1'b0;
  reg                      rst_per_reg = 1'b1;
  reg  [`LROC_PHASE_W-1:0] phase_reg;
  wire [`LROC_PHASE_W-1:0] phase;
  wire                     edge_next;

  assign phase = started_reg ? phase_reg : (phase_start > PH_LAST ? PH_LAST : phase_start);
  assign edge_next = (phase == PH_LAST);

  always @(posedge clk_per) begin
    started_reg <= 1'b1;
    phase_reg   <= edge_next ? {`LROC_PHASE_W{1'b0}} : phase + PH_ONE;
    if (edge_next) rst_per_reg <= rst_in;
  end

  lroc_cmd u_cmd (
      .clk_per       (clk_per),
      .rst_per       (rst_per_reg),
      .bx_phase      (phase),
      .cmd_i         (cmd_i),
      .chip_id       (chip_id),
      .locked        (locked),
      .bad_frame     (bad_frame),
      .m_trig_valid  (m_trig_valid),
      .m_trig_tag    (m_trig_tag),
      .m_trig_first  (m_trig_first),
      .tags_checked  (tags_checked),
      .m_req_valid   (m_req_valid),
      .m_req_tag     (m_req_tag),
      .clear         (clear),
      .bcr           (bcr),
      .ecr           (ecr),
      .inject        (inject),
      .m_reg_wr_valid(m_reg_wr_valid),
      .m_reg_rd_valid(m_reg_rd_valid),
      .m_reg_addr    (m_reg_addr),
      .m_reg_wdata   (m_reg_wdata)
  );

endmodule
