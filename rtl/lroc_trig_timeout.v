// =============================================================================
// lroc_trig_timeout.v : timeout order of Tagged unqueued slots
// =============================================================================
`include "lroc_defs.vh"

module lroc_trig_timeout (
    input  wire                       clk_per,
    input  wire                       rst_per,
    input  wire [  `LROC_PHASE_W-1:0] bx_phase,
    input  wire [`LROC_TIMEOUT_W-1:0] cfg_timeout,
    input  wire                       flush,
    input  wire                       pop,
    input  wire                       unlink_valid,
    input  wire [    `LROC_TAG_W-1:0] unlink_tag,
    input  wire                       push_valid,
    input  wire [    `LROC_TAG_W-1:0] push_tag,
    output wire                       due,
    output wire [    `LROC_TAG_W-1:0] head_tag
);

  // The slots wait in a doubly linked list in the order they became Tagged.
  // A read request takes its slot out of the middle, so the list never holds
  // more than the 64 slots, and the head is the only slot that can be due.
  //
  // Crossings are counted one bit wider than TIMEOUT. A sweep reads one slot's
  // Tagged crossing per crossing and marks the slot old once it has waited
  // 2^LROC_TIMEOUT_W crossings, which it sees within 64 crossings, long before
  // the wider count can wrap. An old slot is due under any nonzero TIMEOUT, so
  // a hold of TIMEOUT = 0 of any length ends with the slot due. The sweep reads
  // in phase 3 and marks in phase 4, both timed by flags one cycle behind the
  // phase, so the phase decode stays off the RAM address and the marks.
  localparam TAGS = `LROC_TAGS;
  localparam TAG_W = `LROC_TAG_W;
  localparam CFG_W = `LROC_TIMEOUT_W;
  localparam TIME_W = CFG_W + 1;
  localparam COUNT_W = TAG_W + 1;
  localparam [`LROC_PHASE_W-1:0] PH_TICK = 4'd0;
  localparam [`LROC_PHASE_W-1:0] PH_HEAD = 4'd1;
  localparam [`LROC_PHASE_W-1:0] PH_DUE = 4'd2;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [TIME_W-1:0] TIME_ONE = 1;
  localparam [TAGS-1:0] SLOT_ONE = 1;
  localparam [TAG_W-1:0] TAG_ONE = 1;

  reg  [ TIME_W-1:0] now_reg;
  reg  [ TIME_W-1:0] now_next;
  reg  [  TAG_W-1:0] head_reg;
  reg  [  TAG_W-1:0] head_next;
  reg  [  TAG_W-1:0] tail_reg;
  reg  [  TAG_W-1:0] tail_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg  [   TAGS-1:0] member_reg;
  reg  [   TAGS-1:0] member_next;
  reg  [ TIME_W-1:0] head_time_reg;
  reg  [ TIME_W-1:0] head_time_next;
  reg                due_reg;
  reg                due_next;
  reg  [   TAGS-1:0] old_reg;
  reg  [   TAGS-1:0] old_next;
  reg  [  TAG_W-1:0] sweep_reg;
  reg  [  TAG_W-1:0] sweep_next;
  reg  [ TIME_W-1:0] sweep_time_reg;
  reg  [ TIME_W-1:0] sweep_time_next;
  reg                sweep_read_reg;
  reg                sweep_mark_reg;

  reg                next_we;
  reg  [  TAG_W-1:0] next_waddr;
  reg  [  TAG_W-1:0] next_wdata;
  reg                prev_we;
  reg  [  TAG_W-1:0] prev_waddr;
  reg  [  TAG_W-1:0] prev_wdata;
  wire [  TAG_W-1:0] next_raddr;
  wire [  TAG_W-1:0] next_rdata;
  wire [  TAG_W-1:0] prev_rdata;
  wire [  TAG_W-1:0] time_raddr;
  wire [ TIME_W-1:0] time_rdata;

  wire               enabled;
  wire               unlink_member;
  wire [ TIME_W-1:0] elapsed;
  wire [ TIME_W-1:0] sweep_elapsed;
  wire               sweep_old;

  assign enabled       = (cfg_timeout != {CFG_W{1'b0}});
  assign unlink_member = unlink_valid & member_reg[unlink_tag];
  assign next_raddr    = unlink_valid ? unlink_tag : head_reg;
  assign time_raddr    = sweep_read_reg ? sweep_reg : head_reg;
  assign elapsed       = now_reg - head_time_reg;
  assign sweep_elapsed = now_reg - sweep_time_reg;
  assign sweep_old     = member_reg[sweep_reg] & sweep_elapsed[TIME_W-1];

  // ---------------------------------------------------------------------------
  // List update, one operation per cycle
  // ---------------------------------------------------------------------------
  always @* begin
    now_next        = now_reg;
    head_next       = head_reg;
    tail_next       = tail_reg;
    count_next      = count_reg;
    member_next     = member_reg;
    head_time_next  = head_time_reg;
    due_next        = due_reg;
    old_next        = old_reg;
    sweep_next      = sweep_reg;
    sweep_time_next = sweep_time_reg;
    next_we         = 1'b0;
    next_waddr      = push_valid ? tail_reg : prev_rdata;
    next_wdata      = push_valid ? push_tag : next_rdata;
    prev_we         = 1'b0;
    prev_waddr      = push_valid ? push_tag : next_rdata;
    prev_wdata      = push_valid ? tail_reg : prev_rdata;

    if (bx_phase == PH_TICK) begin
      now_next = now_reg + TIME_ONE;
    end

    if (bx_phase == PH_HEAD) begin
      head_time_next = time_rdata;
    end

    if (bx_phase == PH_DUE) begin
      due_next = enabled & (count_reg != {COUNT_W{1'b0}}) &
          (old_reg[head_reg] | (elapsed >= {1'b0, cfg_timeout}));
    end

    if (sweep_read_reg) begin
      sweep_time_next = time_rdata;
    end

    if (sweep_mark_reg) begin
      sweep_next = sweep_reg + TAG_ONE;
      if (sweep_old) begin
        old_next[sweep_reg] = 1'b1;
      end
    end

    // head timed out
    if (pop) begin
      member_next[head_reg] = 1'b0;
      count_next            = count_next - COUNT_ONE;
      head_next             = next_rdata;
      due_next              = 1'b0;
    end

    // read request
    if (unlink_member) begin
      member_next[unlink_tag] = 1'b0;
      count_next              = count_next - COUNT_ONE;
      if (unlink_tag == head_reg) begin
        head_next = next_rdata;
        due_next  = 1'b0;
      end else begin
        next_we = 1'b1;
      end
      if (unlink_tag == tail_reg) begin
        tail_next = prev_rdata;
      end else begin
        prev_we = 1'b1;
      end
    end

    // window completed as Tagged
    if (push_valid & enabled) begin
      member_next = member_next | (SLOT_ONE << push_tag);
      count_next  = count_next + COUNT_ONE;
      tail_next   = push_tag;
      if (count_reg == {COUNT_W{1'b0}}) begin
        head_next = push_tag;
      end else begin
        next_we = 1'b1;
      end
      prev_we            = 1'b1;
      old_next[push_tag] = 1'b0;
    end

    if (flush) begin
      count_next  = {COUNT_W{1'b0}};
      member_next = {TAGS{1'b0}};
      due_next    = 1'b0;
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      now_reg        <= {TIME_W{1'b0}};
      head_reg       <= {TAG_W{1'b0}};
      tail_reg       <= {TAG_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      member_reg     <= {TAGS{1'b0}};
      head_time_reg  <= {TIME_W{1'b0}};
      due_reg        <= 1'b0;
      old_reg        <= {TAGS{1'b0}};
      sweep_reg      <= {TAG_W{1'b0}};
      sweep_time_reg <= {TIME_W{1'b0}};
      sweep_read_reg <= 1'b0;
      sweep_mark_reg <= 1'b0;
    end else begin
      now_reg        <= now_next;
      head_reg       <= head_next;
      tail_reg       <= tail_next;
      count_reg      <= count_next;
      member_reg     <= member_next;
      head_time_reg  <= head_time_next;
      due_reg        <= due_next;
      old_reg        <= old_next;
      sweep_reg      <= sweep_next;
      sweep_time_reg <= sweep_time_next;
      sweep_read_reg <= (bx_phase == PH_DUE);
      sweep_mark_reg <= sweep_read_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Links and completion crossings
  // ---------------------------------------------------------------------------
  lroc_ram #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS),
      .AW   (TAG_W)
  ) u_next (
      .clk  (clk_per),
      .we   (next_we),
      .waddr(next_waddr),
      .wdata(next_wdata),
      .raddr(next_raddr),
      .rdata(next_rdata)
  );

  lroc_ram #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS),
      .AW   (TAG_W)
  ) u_prev (
      .clk  (clk_per),
      .we   (prev_we),
      .waddr(prev_waddr),
      .wdata(prev_wdata),
      .raddr(unlink_tag),
      .rdata(prev_rdata)
  );

  lroc_ram #(
      .WIDTH(TIME_W),
      .DEPTH(TAGS),
      .AW   (TAG_W)
  ) u_time (
      .clk  (clk_per),
      .we   (push_valid),
      .waddr(push_tag),
      .wdata(now_reg),
      .raddr(time_raddr),
      .rdata(time_rdata)
  );

  assign due      = due_reg;
  assign head_tag = head_reg;

endmodule
