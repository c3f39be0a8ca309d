// =============================================================================
// lroc_trig_window.v : tag-bus window and window completion stages
// =============================================================================
`include "lroc_defs.vh"

module lroc_trig_window (
    input  wire                      clk_per,
    input  wire                      rst_per,
    input  wire [ `LROC_PHASE_W-1:0] bx_phase,
    input  wire                      release_valid,
    input  wire                      accept,
    input  wire                      clear,
    input  wire [   `LROC_TAG_W-1:0] release_tag,
    input  wire [`LROC_WINDOW_W-1:0] cfg_window,
    output wire                      tb_valid,
    output wire [   `LROC_TAG_W-1:0] tb_tag,
    output wire [`LROC_OFFSET_W-1:0] tb_offset,
    output wire                      comp_due,
    output wire [   `LROC_TAG_W-1:0] comp_due_tag,
    output wire                      comp_next,
    output wire [   `LROC_TAG_W-1:0] comp_next_tag,
    output reg                       win_we,
    output reg  [   `LROC_TAG_W-1:0] win_waddr,
    output reg  [`LROC_OFFSET_W-1:0] win_wdata
);

  // A window that ends by itself completes two crossings after its last word
  // is written, one taken over by a newer release completes one crossing after
  // it. The due stage is loaded in phase 0, before a takeover in phase 4 can
  // load the stage behind it, so the two never meet.
  localparam TAG_W = `LROC_TAG_W;
  localparam OFF_W = `LROC_OFFSET_W;
  localparam [`LROC_PHASE_W-1:0] PH_SHIFT = 4'd0;
  localparam [`LROC_PHASE_W-1:0] PH_SLOT = 4'd4;
  localparam [`LROC_PHASE_W-1:0] PH_CW = `LROC_PHASE_CW;
  localparam [OFF_W-1:0] OFF_ONE = 1;

  reg              active_reg;
  reg              active_next;
  reg  [TAG_W-1:0] tag_reg;
  reg  [TAG_W-1:0] tag_next;
  reg  [OFF_W-1:0] offset_reg;
  reg  [OFF_W-1:0] offset_next;
  reg  [OFF_W-1:0] last_reg;
  reg  [OFF_W-1:0] last_next;
  reg              word_reg;
  reg              word_next;
  reg  [TAG_W-1:0] word_tag_reg;
  reg  [TAG_W-1:0] word_tag_next;
  reg  [OFF_W-1:0] word_offset_reg;
  reg  [OFF_W-1:0] word_offset_next;

  reg              end_reg;
  reg              end_next;
  reg  [TAG_W-1:0] end_tag_reg;
  reg  [TAG_W-1:0] end_tag_next;
  reg              next_reg;
  reg              next_next;
  reg  [TAG_W-1:0] next_tag_reg;
  reg  [TAG_W-1:0] next_tag_next;
  reg              due_reg;
  reg              due_next;
  reg  [TAG_W-1:0] due_tag_reg;
  reg  [TAG_W-1:0] due_tag_next;

  wire             takeover;

  // A release ends the open window even when it is lost.
  assign takeover = release_valid & active_reg & ~clear;

  always @* begin
    active_next      = active_reg;
    tag_next         = tag_reg;
    offset_next      = offset_reg;
    last_next        = last_reg;
    word_next        = word_reg;
    word_tag_next    = word_tag_reg;
    word_offset_next = word_offset_reg;
    end_next         = end_reg;
    end_tag_next     = end_tag_reg;
    next_next        = next_reg;
    next_tag_next    = next_tag_reg;
    due_next         = due_reg;
    due_tag_next     = due_tag_reg;
    win_we           = 1'b0;
    win_waddr        = tag_reg;
    win_wdata        = last_reg;

    // completion stages
    if (bx_phase == PH_SHIFT) begin
      due_next      = next_reg;
      due_tag_next  = next_tag_reg;
      next_next     = end_reg;
      next_tag_next = end_tag_reg;
      end_next      = 1'b0;
    end

    if (bx_phase == PH_SLOT) begin
      // effective window of the older trigger
      if (takeover) begin
        next_next     = 1'b1;
        next_tag_next = tag_reg;
        win_we        = 1'b1;
        win_wdata     = offset_reg - OFF_ONE;
      end

      // a clear kills the windows that have not completed
      if (clear) begin
        active_next = 1'b0;
        end_next    = 1'b0;
        next_next   = 1'b0;
      end else if (release_valid) begin
        active_next = accept;
        tag_next    = release_tag;
        offset_next = {OFF_W{1'b0}};
        last_next   = cfg_window;
      end
    end

    // tag-bus word of the crossing
    if (bx_phase == PH_CW) begin
      word_next        = active_reg;
      word_tag_next    = active_reg ? tag_reg : {TAG_W{1'b0}};
      word_offset_next = active_reg ? offset_reg : {OFF_W{1'b0}};
      if (active_reg) begin
        if (offset_reg == last_reg) begin
          active_next  = 1'b0;
          end_next     = 1'b1;
          end_tag_next = tag_reg;
          win_we       = 1'b1;
        end else begin
          offset_next = offset_reg + OFF_ONE;
        end
      end
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      active_reg      <= 1'b0;
      tag_reg         <= {TAG_W{1'b0}};
      offset_reg      <= {OFF_W{1'b0}};
      last_reg        <= {OFF_W{1'b0}};
      word_reg        <= 1'b0;
      word_tag_reg    <= {TAG_W{1'b0}};
      word_offset_reg <= {OFF_W{1'b0}};
      end_reg         <= 1'b0;
      end_tag_reg     <= {TAG_W{1'b0}};
      next_reg        <= 1'b0;
      next_tag_reg    <= {TAG_W{1'b0}};
      due_reg         <= 1'b0;
      due_tag_reg     <= {TAG_W{1'b0}};
    end else begin
      active_reg      <= active_next;
      tag_reg         <= tag_next;
      offset_reg      <= offset_next;
      last_reg        <= last_next;
      word_reg        <= word_next;
      word_tag_reg    <= word_tag_next;
      word_offset_reg <= word_offset_next;
      end_reg         <= end_next;
      end_tag_reg     <= end_tag_next;
      next_reg        <= next_next;
      next_tag_reg    <= next_tag_next;
      due_reg         <= due_next;
      due_tag_reg     <= due_tag_next;
    end
  end

  assign tb_valid      = word_reg;
  assign tb_tag        = word_tag_reg;
  assign tb_offset     = word_offset_reg;
  assign comp_due      = due_reg;
  assign comp_due_tag  = due_tag_reg;
  assign comp_next     = next_reg;
  assign comp_next_tag = next_tag_reg;

endmodule
