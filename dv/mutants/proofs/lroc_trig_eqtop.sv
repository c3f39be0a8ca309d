// =============================================================================
// lroc_trig_eqtop.sv : trigger table with crossing-aligned resets
// =============================================================================
`include "lroc_defs.vh"

module lroc_trig_eqtop #(
    parameter N_COL = 2
) (
    input  wire                       clk_per,
    input  wire                       rst_in,
    input  wire                       rst_bx_in,
    input  wire [  `LROC_PHASE_W-1:0] phase_start,
    input  wire                       s_trig_valid,
    input  wire [    `LROC_TAG_W-1:0] s_trig_tag,
    input  wire                       s_trig_first,
    input  wire                       s_req_valid,
    input  wire [    `LROC_TAG_W-1:0] s_req_tag,
    input  wire                       clear,
    input  wire                       ecr,
    input  wire                       inj_trig,
    input  wire [   `LROC_BCNT_W-1:0] bcnt,
    input  wire                       bc_err,
    input  wire                       desync,
    input  wire                       gap,
    input  wire [ `LROC_WINDOW_W-1:0] cfg_window,
    input  wire                       cfg_request_mode,
    input  wire [`LROC_TIMEOUT_W-1:0] cfg_timeout,
    input  wire [          N_COL-1:0] col_done,
    output wire [`LROC_CW_TRIG_W-1:0] cw_trig,
    output wire                       m_ev_valid,
    output wire [    `LROC_EVD_W-1:0] m_ev_desc,
    input  wire                       m_ev_ready,
    input  wire                       s_ev_done,
    input  wire                       s_cap_drop,
    output wire                       m_ev_close,
    output wire                       m_ev_mreset,
    output wire                       busy,
    output wire                       trig_lost,
    output wire                       tag_err,
    output wire                       req_err,
    output wire                       timeout,
    output wire [  `LROC_EVCNT_W-1:0] evcnt,
    output wire [    `LROC_TAG_W-1:0] next_tag
);

  localparam [`LROC_PHASE_W-1:0] PH_LAST = `LROC_PHASE_LAST;
  localparam [`LROC_PHASE_W-1:0] PH_ONE = 1;

  // The phase starts at any count and then runs 0 to 9. Both resets change
  // only at a crossing edge, and the periphery reset is asserted in the first
  // crossing, as the reset unit guarantees.
  reg                      started_reg = 1'b0;
  reg                      rst_per_reg = 1'b1;
  reg                      rst_bx_reg = 1'b0;
  reg  [`LROC_PHASE_W-1:0] phase_reg;
  wire [`LROC_PHASE_W-1:0] phase;
  wire                     edge_next;

  assign phase = started_reg ? phase_reg : (phase_start > PH_LAST ? PH_LAST : phase_start);
  assign edge_next = (phase == PH_LAST);

  always @(posedge clk_per) begin
    started_reg <= 1'b1;
    phase_reg   <= edge_next ? {`LROC_PHASE_W{1'b0}} : phase + PH_ONE;
    if (edge_next) begin
      rst_per_reg <= rst_in;
      rst_bx_reg  <= rst_bx_in;
    end
  end

  lroc_trig #(
      .N_COL(N_COL)
  ) u_trig (
      .clk_per         (clk_per),
      .rst_per         (rst_per_reg),
      .rst_bx_per      (rst_bx_reg),
      .bx_phase        (phase),
      .s_trig_valid    (s_trig_valid),
      .s_trig_tag      (s_trig_tag),
      .s_trig_first    (s_trig_first),
      .s_req_valid     (s_req_valid),
      .s_req_tag       (s_req_tag),
      .clear           (clear),
      .ecr             (ecr),
      .inj_trig        (inj_trig),
      .bcnt            (bcnt),
      .bc_err          (bc_err),
      .desync          (desync),
      .gap             (gap),
      .cfg_window      (cfg_window),
      .cfg_request_mode(cfg_request_mode),
      .cfg_timeout     (cfg_timeout),
      .col_done        (col_done),
      .cw_trig         (cw_trig),
      .m_ev_valid      (m_ev_valid),
      .m_ev_desc       (m_ev_desc),
      .m_ev_ready      (m_ev_ready),
      .s_ev_done       (s_ev_done),
      .s_cap_drop      (s_cap_drop),
      .m_ev_close      (m_ev_close),
      .m_ev_mreset     (m_ev_mreset),
      .busy            (busy),
      .trig_lost       (trig_lost),
      .tag_err         (tag_err),
      .req_err         (req_err),
      .timeout         (timeout),
      .evcnt           (evcnt),
      .next_tag        (next_tag)
  );

endmodule
