// =============================================================================
// lroc_cmd.v : command frame alignment, lock and decode
// =============================================================================
`include "lroc_defs.vh"

module lroc_cmd (
    input  wire                       clk_per,
    input  wire                       rst_per,
    input  wire [  `LROC_PHASE_W-1:0] bx_phase,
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

  localparam NIBBLE_W = `LROC_CMD_W;
  localparam FRAME_W = `LROC_CMD_FRAME_W;
  localparam CANDIDATES = 4;
  localparam WINDOW_W = FRAME_W + CANDIDATES;
  localparam SEARCH_W = 2;
  localparam GROUP_W = CANDIDATES * SEARCH_W;
  localparam GROUPS = FRAME_W / NIBBLE_W;
  localparam RING_W = GROUPS * GROUP_W;
  localparam SEL_W = 2;
  localparam SLOT_W = 2;
  localparam BAD_W = 3;
  localparam EVENT_W = 2;
  localparam PATTERN_W = 4;
  localparam BYTE_W = 8;
  localparam ID_W = `LROC_CHIP_ID_W;

  // clk_per phases of the decode pipeline
  localparam [`LROC_PHASE_W-1:0] PHASE_SAMPLE = `LROC_PHASE_LAST;
  localparam [`LROC_PHASE_W-1:0] PHASE_CHECK = 4'd0;
  localparam [`LROC_PHASE_W-1:0] PHASE_DECODE = `LROC_PHASE_CMD - 4'd1;
  localparam [`LROC_PHASE_W-1:0] PHASE_BAD_2 = `LROC_PHASE_CMD + 4'd1;
  localparam [`LROC_PHASE_W-1:0] PHASE_BAD_3 = `LROC_PHASE_CMD + 4'd3;

  // register access states, named after the data frame expected next
  localparam ACC_W = 3;
  localparam [ACC_W-1:0] ACC_IDLE = 3'd0;
  localparam [ACC_W-1:0] ACC_WR_ADDR = 3'd1;
  localparam [ACC_W-1:0] ACC_WR_DATA_HI = 3'd2;
  localparam [ACC_W-1:0] ACC_WR_DATA_LO = 3'd3;
  localparam [ACC_W-1:0] ACC_RD_ADDR = 3'd4;

  localparam integer LOCK_SYNCS = `LROC_LOCK_SYNCS;
  localparam integer UNLOCK_BAD = `LROC_UNLOCK_BAD;
  localparam integer SEARCH_LAST_N = LOCK_SYNCS - 1;
  localparam integer BAD_LAST_N = UNLOCK_BAD - 1;
  localparam [SEARCH_W-1:0] SEARCH_LAST = SEARCH_LAST_N[SEARCH_W-1:0];
  localparam [BAD_W-1:0] BAD_LAST = BAD_LAST_N[BAD_W-1:0];

  // ---------------------------------------------------------------------------
  // Bit window
  // ---------------------------------------------------------------------------
  // Sampled at the edge that ends each crossing. During crossing C the window
  // holds the bits of crossings C-5 (bits 19:16) to C-1 (bits 3:0), and
  // candidate m is the frame that starts at bit m of crossing C-5, so every
  // candidate takes effect in the current crossing.
  reg [WINDOW_W-1:0] window_reg;

  always @(posedge clk_per) begin
    if (rst_per) window_reg <= {WINDOW_W{1'b0}};
    else if (bx_phase == PHASE_SAMPLE) window_reg <= {window_reg[WINDOW_W-NIBBLE_W-1:0], cmd_i};
  end

  // ---------------------------------------------------------------------------
  // Candidate checks
  // ---------------------------------------------------------------------------
  reg  [             SEL_W-1:0] lock_sel_reg;
  reg  [           FRAME_W-1:0] frame_reg;
  reg  [        CANDIDATES-1:0] sync_reg;
  reg                           id_hit_reg;
  reg                           id_all_reg;
  wire [        CANDIDATES-1:0] sync_hit;
  wire [CANDIDATES*FRAME_W-1:0] candidate_frames;
  wire [           FRAME_W-1:0] frame_sel;
  wire [              ID_W-1:0] frame_id;

  genvar cand;
  generate
    for (cand = 0; cand < CANDIDATES; cand = cand + 1) begin : g_candidate
      assign candidate_frames[cand*FRAME_W+:FRAME_W] = window_reg[WINDOW_W-1-cand-:FRAME_W];
      assign sync_hit[cand] = (window_reg[WINDOW_W-1-cand-:FRAME_W] == `LROC_SYNC_FRAME);
    end
  endgenerate

  assign frame_sel = candidate_frames[lock_sel_reg*FRAME_W+:FRAME_W];
  assign frame_id  = frame_sel[`LROC_FR_CHIP_ID];

  // The chip ID field is compared here, a cycle ahead of the decode, so that
  // the compare stays out of the decode cone. Frames without an ID ignore it.
  always @(posedge clk_per) begin
    if (rst_per) begin
      frame_reg  <= {FRAME_W{1'b0}};
      sync_reg   <= {CANDIDATES{1'b0}};
      id_hit_reg <= 1'b0;
      id_all_reg <= 1'b0;
    end else if (bx_phase == PHASE_CHECK) begin
      frame_reg  <= frame_sel;
      sync_reg   <= sync_hit;
      id_hit_reg <= (frame_id == chip_id) | (frame_id == `LROC_CHIP_ID_ALL);
      id_all_reg <= (frame_id == `LROC_CHIP_ID_ALL);
    end
  end

  // ---------------------------------------------------------------------------
  // Alignment search
  // ---------------------------------------------------------------------------
  // Each offset keeps a count of consecutive sync frames. The four offsets of
  // one crossing form a group, and the groups rotate once per crossing so
  // that the group of the current offsets is always at the bottom.
  reg  [ RING_W-1:0] ring_reg;
  reg  [ RING_W-1:0] ring_next;
  reg  [GROUP_W-1:0] group_next;
  reg                lock_found;
  reg  [  SEL_W-1:0] lock_found_sel;
  wire [GROUP_W-1:0] group_now;
  reg                locked_reg;

  assign group_now = ring_reg[GROUP_W-1:0];

  integer m;
  always @* begin
    group_next     = {GROUP_W{1'b0}};
    lock_found     = 1'b0;
    lock_found_sel = {SEL_W{1'b0}};
    for (m = CANDIDATES - 1; m >= 0; m = m - 1) begin
      if (sync_reg[m]) begin
        group_next[m*SEARCH_W+:SEARCH_W] = group_now[m*SEARCH_W+:SEARCH_W] + {{(SEARCH_W - 1) {1'b0}}, 1'b1};
        if (group_now[m*SEARCH_W+:SEARCH_W] == SEARCH_LAST) begin
          lock_found     = 1'b1;
          lock_found_sel = m[SEL_W-1:0];
        end
      end
    end
    // while locked the other offsets are ignored
    if (locked_reg) ring_next = {RING_W{1'b0}};
    else ring_next = {group_next, ring_reg[RING_W-1:GROUP_W]};
  end

  // ---------------------------------------------------------------------------
  // Frame classification
  // ---------------------------------------------------------------------------
  reg  [SLOT_W-1:0] slot_reg;
  reg  [ ACC_W-1:0] acc_state_reg;
  wire              frame_due;
  wire [       3:0] code;
  wire [       1:0] index;
  wire              parity_ok;
  reg               data_expected;
  reg               command_ok;

  assign frame_due = locked_reg & (slot_reg == {SLOT_W{1'b0}});
  assign code = frame_reg[`LROC_FR_CODE];
  assign parity_ok = (^{frame_reg[15:8], frame_reg[1]}) & (^{frame_reg[7:2], frame_reg[0]});

  assign index = frame_reg[`LROC_FR_INDEX];

  always @* begin
    case (acc_state_reg)
      ACC_WR_ADDR:    data_expected = (index == `LROC_INDEX_ADDR);
      ACC_WR_DATA_HI: data_expected = (index == `LROC_INDEX_HIGH);
      ACC_WR_DATA_LO: data_expected = (index == `LROC_INDEX_LOW);
      ACC_RD_ADDR:    data_expected = (index == `LROC_INDEX_ADDR);
      default:        data_expected = 1'b0;
    endcase
  end

  // every good frame other than data
  always @* begin
    case (code)
      `LROC_CODE_TRIGGER:   command_ok = (frame_reg[`LROC_FR_PATTERN] != {PATTERN_W{1'b0}});
      `LROC_CODE_READ_REQ:  command_ok = 1'b1;
      `LROC_CODE_CLEAR:     command_ok = 1'b1;
      `LROC_CODE_BCR:       command_ok = 1'b1;
      `LROC_CODE_ECR:       command_ok = 1'b1;
      `LROC_CODE_REG_WRITE: command_ok = 1'b1;
      `LROC_CODE_REG_READ:  command_ok = 1'b1;
      `LROC_CODE_INJECT:    command_ok = 1'b1;
      `LROC_CODE_SYNC:      command_ok = (frame_reg == `LROC_SYNC_FRAME);
      default:              command_ok = 1'b0;
    endcase
  end

  wire data_ok;
  wire execute;
  wire frame_bad;
  wire in_access;
  wire abort;

  assign data_ok   = frame_due & parity_ok & (code == `LROC_CODE_DATA) & data_expected;
  assign execute   = frame_due & parity_ok & command_ok;
  assign frame_bad = frame_due & ~data_ok & ~execute;
  assign in_access = (acc_state_reg != ACC_IDLE);
  assign abort     = frame_due & in_access & ~data_ok;

  // ---------------------------------------------------------------------------
  // Lock, bad-frame run and register access state
  // ---------------------------------------------------------------------------
  reg  [ SEL_W-1:0] lock_sel_next;
  reg               locked_next;
  reg  [SLOT_W-1:0] slot_next;
  reg  [ BAD_W-1:0] bad_run_reg;
  reg  [ BAD_W-1:0] bad_run_next;
  reg  [ ACC_W-1:0] acc_state_next;
  reg  [BYTE_W-1:0] wr_addr_reg;
  reg  [BYTE_W-1:0] wr_addr_next;
  reg  [BYTE_W-1:0] wr_high_reg;
  reg  [BYTE_W-1:0] wr_high_next;
  reg               acc_hit_reg;
  reg               acc_hit_next;
  reg               acc_all_reg;
  reg               acc_all_next;
  reg               unlock;
  wire              access_start;
  wire              wr_done;
  wire              rd_done;

  assign access_start = execute & ((code == `LROC_CODE_REG_WRITE) | (code == `LROC_CODE_REG_READ));
  assign wr_done      = data_ok & (acc_state_reg == ACC_WR_DATA_LO);
  assign rd_done      = data_ok & (acc_state_reg == ACC_RD_ADDR);

  always @* begin
    locked_next    = locked_reg;
    lock_sel_next  = lock_sel_reg;
    slot_next      = slot_reg + {{(SLOT_W - 1) {1'b0}}, 1'b1};
    bad_run_next   = bad_run_reg;
    acc_state_next = acc_state_reg;
    wr_addr_next   = wr_addr_reg;
    wr_high_next   = wr_high_reg;
    acc_hit_next   = acc_hit_reg;
    acc_all_next   = acc_all_reg;
    unlock         = 1'b0;

    // lock on the fourth sync at one offset
    if (!locked_reg && lock_found) begin
      locked_next    = 1'b1;
      lock_sel_next  = lock_found_sel;
      slot_next      = {{(SLOT_W - 1) {1'b0}}, 1'b1};
      bad_run_next   = {BAD_W{1'b0}};
      acc_state_next = ACC_IDLE;
    end

    // register access slots, parsed alike whatever chip the access addresses
    if (frame_due) begin
      if (data_ok) begin
        case (acc_state_reg)
          ACC_WR_ADDR: begin
            wr_addr_next   = frame_reg[`LROC_FR_DATA];
            acc_state_next = ACC_WR_DATA_HI;
          end
          ACC_WR_DATA_HI: begin
            wr_high_next   = frame_reg[`LROC_FR_DATA];
            acc_state_next = ACC_WR_DATA_LO;
          end
          default: acc_state_next = ACC_IDLE;
        endcase
      end else begin
        acc_state_next = ACC_IDLE;
      end
      if (access_start) begin
        acc_state_next = (code == `LROC_CODE_REG_WRITE) ? ACC_WR_ADDR : ACC_RD_ADDR;
        acc_hit_next   = id_hit_reg;
        acc_all_next   = id_all_reg;
      end
    end

    // bad-frame run and loss of lock
    if (frame_due) begin
      if (frame_bad) begin
        if (bad_run_reg == BAD_LAST) begin
          unlock         = 1'b1;
          locked_next    = 1'b0;
          bad_run_next   = {BAD_W{1'b0}};
          acc_state_next = ACC_IDLE;
        end else begin
          bad_run_next = bad_run_reg + {{(BAD_W - 1) {1'b0}}, 1'b1};
        end
      end else begin
        bad_run_next = {BAD_W{1'b0}};
      end
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      ring_reg      <= {RING_W{1'b0}};
      locked_reg    <= 1'b0;
      lock_sel_reg  <= {SEL_W{1'b0}};
      slot_reg      <= {SLOT_W{1'b0}};
      bad_run_reg   <= {BAD_W{1'b0}};
      acc_state_reg <= ACC_IDLE;
      wr_addr_reg   <= {BYTE_W{1'b0}};
      wr_high_reg   <= {BYTE_W{1'b0}};
      acc_hit_reg   <= 1'b0;
      acc_all_reg   <= 1'b0;
    end else if (bx_phase == PHASE_DECODE) begin
      ring_reg      <= ring_next;
      locked_reg    <= locked_next;
      lock_sel_reg  <= lock_sel_next;
      slot_reg      <= slot_next;
      bad_run_reg   <= bad_run_next;
      acc_state_reg <= acc_state_next;
      wr_addr_reg   <= wr_addr_next;
      wr_high_reg   <= wr_high_next;
      acc_hit_reg   <= acc_hit_next;
      acc_all_reg   <= acc_all_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Execution by chip ID
  // ---------------------------------------------------------------------------
  // The line registers decide the automatic injection triggers, which take
  // tags, so they must agree on every chip and are written only by ID 15.
  wire line_addr;
  wire wr_exec;
  wire rd_exec;
  wire req_exec;
  wire clear_exec;

  assign line_addr = (wr_addr_reg == `LROC_REG_LATENCY) | (wr_addr_reg == `LROC_REG_INJ_CTRL) |
                     (wr_addr_reg == `LROC_REG_INJ_DELAY) | (wr_addr_reg == `LROC_REG_INJ_WIDTH);

  assign wr_exec = wr_done & acc_hit_reg & (acc_all_reg | ~line_addr);
  assign rd_exec = rd_done & acc_hit_reg;
  assign req_exec = execute & (code == `LROC_CODE_READ_REQ) & id_hit_reg;
  assign clear_exec = execute & (code == `LROC_CODE_CLEAR) & id_hit_reg;

  // ---------------------------------------------------------------------------
  // Trigger release
  // ---------------------------------------------------------------------------
  // The first pattern bit is released with the frame, the other three in the
  // next three crossings. Frames at one offset are four crossings apart, so
  // the pending bits are always gone before the next trigger frame.
  reg  [  PATTERN_W-2:0] pending_reg;
  reg  [  PATTERN_W-2:0] pending_next;
  reg  [`LROC_TAG_W-1:0] pending_tag_reg;
  reg  [`LROC_TAG_W-1:0] pending_tag_next;
  reg                    trig_fire;
  reg  [`LROC_TAG_W-1:0] trig_fire_tag;
  wire                   trig_frame;
  wire [  PATTERN_W-1:0] pattern;

  assign trig_frame = execute & (code == `LROC_CODE_TRIGGER);
  assign pattern    = frame_reg[`LROC_FR_PATTERN];

  always @* begin
    if (trig_frame) begin
      trig_fire = pattern[PATTERN_W-1];
      trig_fire_tag = frame_reg[`LROC_FR_TAG];
      pending_next = pattern[PATTERN_W-2:0];
      pending_tag_next = frame_reg[`LROC_FR_TAG] + {{(`LROC_TAG_W - 1) {1'b0}}, pattern[PATTERN_W-1]};
    end else begin
      trig_fire        = pending_reg[PATTERN_W-2];
      trig_fire_tag    = pending_tag_reg;
      pending_next     = {pending_reg[PATTERN_W-3:0], 1'b0};
      pending_tag_next = pending_tag_reg + {{(`LROC_TAG_W - 1) {1'b0}}, pending_reg[PATTERN_W-2]};
    end
    if (unlock) pending_next = {(PATTERN_W - 1) {1'b0}};
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      pending_reg     <= {(PATTERN_W - 1) {1'b0}};
      pending_tag_reg <= {`LROC_TAG_W{1'b0}};
    end else if (bx_phase == PHASE_DECODE) begin
      pending_reg     <= pending_next;
      pending_tag_reg <= pending_tag_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Dropped-frame events
  // ---------------------------------------------------------------------------
  // A crossing can hold two events (a bad frame and an aborted write, or the
  // eighth bad frame and the loss of lock). They leave as separate pulses in
  // phases 2, 4 and 6.
  wire [EVENT_W-1:0] events;
  reg  [EVENT_W-1:0] events_left_reg;
  reg  [EVENT_W-1:0] events_left_next;
  reg                bad_frame_next;

  assign events = {1'b0, frame_bad} + {1'b0, abort} + {1'b0, unlock};

  always @* begin
    bad_frame_next   = 1'b0;
    events_left_next = events_left_reg;
    if (bx_phase == PHASE_DECODE) begin
      bad_frame_next = (events != {EVENT_W{1'b0}});
      events_left_next = bad_frame_next ? events - {{(EVENT_W - 1) {1'b0}}, 1'b1} : {EVENT_W{1'b0}};
    end else if ((bx_phase == PHASE_BAD_2) || (bx_phase == PHASE_BAD_3)) begin
      bad_frame_next = (events_left_reg != {EVENT_W{1'b0}});
      if (bad_frame_next) events_left_next = events_left_reg - {{(EVENT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Output pulses
  // ---------------------------------------------------------------------------
  reg                        trig_valid_reg;
  reg  [    `LROC_TAG_W-1:0] trig_tag_reg;
  reg                        req_valid_reg;
  reg  [    `LROC_TAG_W-1:0] req_tag_reg;
  reg                        clear_reg;
  reg                        bcr_reg;
  reg                        ecr_reg;
  reg                        inject_reg;
  reg                        reg_wr_reg;
  reg                        reg_rd_reg;
  reg  [  `LROC_RADDR_W-1:0] reg_addr_reg;
  reg  [`LROC_RDATA16_W-1:0] reg_wdata_reg;
  reg                        bad_frame_reg;
  reg                        trig_first_reg;
  reg                        tags_checked_reg;
  wire                       decode;

  assign decode = (bx_phase == PHASE_DECODE);

  always @(posedge clk_per) begin
    if (rst_per) begin
      trig_valid_reg  <= 1'b0;
      trig_tag_reg    <= {`LROC_TAG_W{1'b0}};
      req_valid_reg   <= 1'b0;
      req_tag_reg     <= {`LROC_TAG_W{1'b0}};
      clear_reg       <= 1'b0;
      bcr_reg         <= 1'b0;
      ecr_reg         <= 1'b0;
      inject_reg      <= 1'b0;
      reg_wr_reg      <= 1'b0;
      reg_rd_reg      <= 1'b0;
      reg_addr_reg    <= {`LROC_RADDR_W{1'b0}};
      reg_wdata_reg   <= {`LROC_RDATA16_W{1'b0}};
      bad_frame_reg   <= 1'b0;
      events_left_reg <= {EVENT_W{1'b0}};
    end else begin
      trig_valid_reg  <= decode & trig_fire;
      req_valid_reg   <= decode & req_exec;
      clear_reg       <= decode & clear_exec;
      bcr_reg         <= decode & execute & (code == `LROC_CODE_BCR);
      ecr_reg         <= decode & execute & (code == `LROC_CODE_ECR);
      inject_reg      <= decode & execute & (code == `LROC_CODE_INJECT);
      reg_wr_reg      <= decode & wr_exec;
      reg_rd_reg      <= decode & rd_exec;
      bad_frame_reg   <= bad_frame_next;
      events_left_reg <= events_left_next;
      if (decode && trig_fire) trig_tag_reg <= trig_fire_tag;
      if (decode && req_exec) req_tag_reg <= frame_reg[`LROC_FR_TAG];
      if (decode && wr_exec) begin
        reg_addr_reg  <= wr_addr_reg;
        reg_wdata_reg <= {wr_high_reg, frame_reg[`LROC_FR_DATA]};
      end else if (decode && rd_exec) begin
        reg_addr_reg <= frame_reg[`LROC_FR_DATA];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First trigger after reset
  // ---------------------------------------------------------------------------
  // The first command trigger takes its tag unchecked. Tags count as checked
  // from the cycle after its release pulse, so a read in the release crossing
  // still finds the flag clear.
  always @(posedge clk_per) begin
    if (rst_per) begin
      trig_first_reg   <= 1'b0;
      tags_checked_reg <= 1'b0;
    end else begin
      trig_first_reg   <= decode & trig_fire & ~tags_checked_reg;
      tags_checked_reg <= tags_checked_reg | trig_first_reg;
    end
  end

  assign locked         = locked_reg;
  assign bad_frame      = bad_frame_reg;
  assign m_trig_valid   = trig_valid_reg;
  assign m_trig_tag     = trig_tag_reg;
  assign m_trig_first   = trig_first_reg;
  assign tags_checked   = tags_checked_reg;
  assign m_req_valid    = req_valid_reg;
  assign m_req_tag      = req_tag_reg;
  assign clear          = clear_reg;
  assign bcr            = bcr_reg;
  assign ecr            = ecr_reg;
  assign inject         = inject_reg;
  assign m_reg_wr_valid = reg_wr_reg;
  assign m_reg_rd_valid = reg_rd_reg;
  assign m_reg_addr     = reg_addr_reg;
  assign m_reg_wdata    = reg_wdata_reg;

endmodule
