// =============================================================================
// lroc_trig.v : trigger table, tag bus and drain sequencing
// =============================================================================
`include "lroc_defs.vh"

module lroc_trig #(
    parameter N_COL = `LROC_NCOL_CHIP
) (
    input  wire                       clk_per,
    input  wire                       rst_per,
    input  wire                       rst_bx_per,
    input  wire [  `LROC_PHASE_W-1:0] bx_phase,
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

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam TAGS = `LROC_TAGS;
  localparam TAG_W = `LROC_TAG_W;
  localparam ST_W = `LROC_SLOT_W;
  localparam OFF_W = `LROC_OFFSET_W;
  localparam EVCNT_W = `LROC_EVCNT_W;
  localparam DESC_W = `LROC_EVCNT_W + `LROC_BCNT_W + `LROC_HFLAG_W;
  localparam EXT_W = EVCNT_W - TAG_W;

  // work of each clk_per phase in a crossing
  localparam [`LROC_PHASE_W-1:0] PH_DONE = 4'd0;
  localparam [`LROC_PHASE_W-1:0] PH_LOOK = 4'd3;
  localparam [`LROC_PHASE_W-1:0] PH_SLOT = 4'd4;
  localparam [`LROC_PHASE_W-1:0] PH_REQ = 4'd5;
  localparam [`LROC_PHASE_W-1:0] PH_PUSH = 4'd6;
  localparam [`LROC_PHASE_W-1:0] PH_CW = `LROC_PHASE_CW;
  localparam [`LROC_PHASE_W-1:0] PH_BUSY = `LROC_PHASE_LAST;

  localparam [TAG_W-1:0] TAG_ONE = 1;
  localparam [EVCNT_W-1:0] EVCNT_ONE = 1;
  localparam [TAGS-1:0] SLOT_ONE = 1;

  wire ph_done;
  wire ph_look;
  wire ph_slot;
  wire ph_req;
  wire ph_push;
  wire ph_cw;
  wire ph_busy;

  assign ph_done = (bx_phase == PH_DONE);
  assign ph_look = (bx_phase == PH_LOOK);
  assign ph_slot = (bx_phase == PH_SLOT);
  assign ph_req  = (bx_phase == PH_REQ);
  assign ph_push = (bx_phase == PH_PUSH);
  assign ph_cw   = (bx_phase == PH_CW);
  assign ph_busy = (bx_phase == PH_BUSY);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // slot table
  wire [   TAGS*ST_W-1:0] state_flat;
  wire [        TAGS-1:0] free_vec;
  wire [        TAGS-1:0] queued_vec;
  wire [        TAGS-1:0] mreset_vec;

  // commands of the crossing
  reg                     cmd_trig_reg;
  reg  [       TAG_W-1:0] cmd_tag_reg;
  reg                     cmd_first_reg;
  reg                     inj_reg;
  reg                     req_reg;
  reg  [       TAG_W-1:0] req_tag_reg;
  reg                     clear_reg;
  reg                     ecr_reg;
  reg  [`LROC_BCNT_W-1:0] bcnt_reg;
  reg                     desync_reg;
  reg                     gap_reg;

  // lookups of phase 3
  reg                     rel_reg;
  reg  [       TAG_W-1:0] rel_tag_reg;
  reg                     rel_free_reg;
  reg                     rel_inj_reg;
  reg                     inj_lost_reg;
  reg                     mismatch_reg;
  reg  [     EVCNT_W-1:0] rel_evcnt_reg;
  reg                     req_seen_reg;
  reg                     req_ok_reg;
  reg                     req_tagged_reg;
  reg  [       TAG_W-1:0] req_slot_reg;
  reg                     to_fire_reg;
  reg  [       TAG_W-1:0] to_slot_reg;
  reg                     clear_cr_reg;
  reg                     ecr_cr_reg;

  // counters and pending flags
  reg  [       TAG_W-1:0] tag_cnt_reg;
  reg  [       TAG_W-1:0] tag_cnt_next;
  reg  [     EVCNT_W-1:0] evcnt_reg;
  reg  [     EVCNT_W-1:0] evcnt_next;
  reg                     bc_pend_reg;
  reg                     bc_pend_next;
  reg                     lost_pend_reg;
  reg                     lost_pend_next;

  // window and tag operation
  wire                    tb_valid;
  wire [       TAG_W-1:0] tb_tag;
  wire [       OFF_W-1:0] tb_offset;
  wire                    comp_due;
  wire [       TAG_W-1:0] comp_due_tag;
  wire                    comp_next;
  wire [       TAG_W-1:0] comp_next_tag;
  wire                    win_we;
  wire [       TAG_W-1:0] win_waddr;
  wire [       OFF_W-1:0] win_wdata;
  wire                    drain_go;
  wire                    drop_issue;
  wire                    drop_due;
  wire [       TAG_W-1:0] drop_due_tag;
  wire                    mrst_cross;
  wire [  `LROC_OP_W-1:0] op;
  wire [       TAG_W-1:0] op_tag;
  reg                     push_reg;
  reg  [       TAG_W-1:0] push_tag_reg;

  // busy and status pulses
  reg                     few_free_reg;
  reg                     next_taken_reg;
  reg                     busy_reg;
  reg                     trig_lost_reg;
  reg                     tag_err_reg;
  reg                     req_err_reg;
  reg                     timeout_reg;

  // queue and timeout
  wire                    cand_avail;
  wire                    cand_redrain;
  wire [       TAG_W-1:0] cand_tag;
  wire [       TAG_W-1:0] head_tag;
  wire                    ev_free;
  wire                    to_due;
  wire [       TAG_W-1:0] to_head;
  wire                    dropq_valid;
  wire [       TAG_W-1:0] dropq_tag;
  wire                    dropq_ready;
  wire [         TAG_W:0] dropq_level;

  // ---------------------------------------------------------------------------
  // Commands of the crossing
  // ---------------------------------------------------------------------------
  // The pulses arrive in phase 2 and are held until the lookups of phase 3.
  wire                    trig_in;

  assign trig_in = s_trig_valid | inj_trig;

  always @(posedge clk_per) begin
    if (rst_per) begin
      cmd_trig_reg <= 1'b0;
      inj_reg      <= 1'b0;
      req_reg      <= 1'b0;
      clear_reg    <= 1'b0;
      ecr_reg      <= 1'b0;
    end else begin
      cmd_trig_reg <= s_trig_valid | (cmd_trig_reg & ~ph_look);
      inj_reg      <= inj_trig | (inj_reg & ~ph_look);
      req_reg      <= s_req_valid | (req_reg & ~ph_look);
      clear_reg    <= clear | (clear_reg & ~ph_look);
      ecr_reg      <= ecr | (ecr_reg & ~ph_look);
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      cmd_tag_reg   <= {TAG_W{1'b0}};
      cmd_first_reg <= 1'b0;
      req_tag_reg   <= {TAG_W{1'b0}};
      bcnt_reg      <= {`LROC_BCNT_W{1'b0}};
      desync_reg    <= 1'b0;
      gap_reg       <= 1'b0;
    end else begin
      if (s_trig_valid) begin
        cmd_tag_reg   <= s_trig_tag;
        cmd_first_reg <= s_trig_first;
      end
      if (s_req_valid) begin
        req_tag_reg <= s_req_tag;
      end
      if (trig_in) begin
        bcnt_reg   <= bcnt;
        desync_reg <= desync;
        gap_reg    <= gap;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag difference and count base
  // ---------------------------------------------------------------------------
  // Formed one cycle ahead of the lookups from the same inputs, so that the
  // phase-3 cycle holds only the 32-bit add. The tag counter and the event
  // counter change in phase 4 only, so the values match those of phase 3.
  wire               cmd_trig_next;
  wire [  TAG_W-1:0] cmd_tag_next;
  wire               cmd_first_next;
  wire               ecr_next;
  wire [  TAG_W-1:0] tag_diff_next;
  reg  [  TAG_W-1:0] tag_diff_reg;
  reg  [EVCNT_W-1:0] evcnt_shift_reg;
  reg  [EVCNT_W-1:0] evcnt_base_reg;

  assign cmd_trig_next  = s_trig_valid | (cmd_trig_reg & ~ph_look);
  assign cmd_tag_next   = s_trig_valid ? s_trig_tag : cmd_tag_reg;
  assign cmd_first_next = s_trig_valid ? s_trig_first : cmd_first_reg;
  assign ecr_next       = ecr | (ecr_reg & ~ph_look);
  assign tag_diff_next  = cmd_tag_next - tag_cnt_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      tag_diff_reg    <= {TAG_W{1'b0}};
      evcnt_shift_reg <= {EVCNT_W{1'b0}};
      evcnt_base_reg  <= {EVCNT_W{1'b0}};
    end else begin
      tag_diff_reg <= tag_diff_next;
      evcnt_shift_reg <= (cmd_trig_next & ~cmd_first_next) ?
          {{EXT_W{tag_diff_next[TAG_W-1]}}, tag_diff_next} : {EVCNT_W{1'b0}};
      evcnt_base_reg <= ecr_next ? {EVCNT_W{1'b0}} : evcnt_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase 3: tag check, slot lookups and timeout
  // ---------------------------------------------------------------------------
  wire             rel_any;
  wire [TAG_W-1:0] rel_tag;
  wire [ ST_W-1:0] req_state;
  wire             req_ok;
  wire             to_fire;

  // A command trigger that misses the counter adopts its tag, and its event
  // count moves by the tag difference read as a signed number. The first
  // command trigger after a periphery reset adopts its tag without a check.
  assign rel_any = cmd_trig_reg | inj_reg;
  assign rel_tag = cmd_trig_reg ? cmd_tag_reg : tag_cnt_reg;
  assign req_state = state_flat[req_tag_reg*ST_W+:ST_W];
  assign req_ok      = req_reg & ~clear_reg & ~queued_vec[req_tag_reg] &
      ((req_state == `LROC_SLOT_PENDING) | (req_state == `LROC_SLOT_TAGGED));
  assign to_fire = to_due & ~clear_reg & ~(req_ok & (req_tag_reg == to_head));

  always @(posedge clk_per) begin
    if (rst_per) begin
      rel_reg        <= 1'b0;
      rel_tag_reg    <= {TAG_W{1'b0}};
      rel_free_reg   <= 1'b0;
      rel_inj_reg    <= 1'b0;
      inj_lost_reg   <= 1'b0;
      mismatch_reg   <= 1'b0;
      rel_evcnt_reg  <= {EVCNT_W{1'b0}};
      req_seen_reg   <= 1'b0;
      req_ok_reg     <= 1'b0;
      req_tagged_reg <= 1'b0;
      req_slot_reg   <= {TAG_W{1'b0}};
      to_fire_reg    <= 1'b0;
      to_slot_reg    <= {TAG_W{1'b0}};
      clear_cr_reg   <= 1'b0;
      ecr_cr_reg     <= 1'b0;
    end else if (ph_look) begin
      rel_reg        <= rel_any;
      rel_tag_reg    <= rel_tag;
      rel_free_reg   <= free_vec[rel_tag];
      rel_inj_reg    <= inj_reg & ~cmd_trig_reg;
      inj_lost_reg   <= inj_reg & cmd_trig_reg;
      mismatch_reg   <= cmd_trig_reg & ~cmd_first_reg & (tag_diff_reg != {TAG_W{1'b0}});
      rel_evcnt_reg  <= evcnt_base_reg + evcnt_shift_reg;
      req_seen_reg   <= req_reg;
      req_ok_reg     <= req_ok;
      req_tagged_reg <= (req_state == `LROC_SLOT_TAGGED);
      req_slot_reg   <= req_tag_reg;
      to_fire_reg    <= to_fire;
      to_slot_reg    <= to_head;
      clear_cr_reg   <= clear_reg;
      ecr_cr_reg     <= ecr_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase 4: release, counters and header flags
  // ---------------------------------------------------------------------------
  wire              accept;
  wire              lost_cmd;
  wire [DESC_W-1:0] desc_wdata;

  // A trigger released in the crossing of a clear takes its tag and count and
  // is cleared with the rest, so it drives no tag-bus word.
  assign accept = rel_reg & rel_free_reg & ~clear_cr_reg;
  assign lost_cmd = rel_reg & ~rel_free_reg;

  assign desc_wdata = {
    rel_evcnt_reg,
    bcnt_reg,
    mismatch_reg,
    bc_pend_reg | bc_err,
    lost_pend_reg | inj_lost_reg,
    desync_reg,
    gap_reg,
    rel_inj_reg
  };

  always @* begin
    tag_cnt_next   = tag_cnt_reg;
    evcnt_next     = evcnt_reg;
    bc_pend_next   = bc_pend_reg | bc_err;
    lost_pend_next = lost_pend_reg;

    if (ph_slot) begin
      if (rel_reg) begin
        tag_cnt_next = rel_tag_reg + TAG_ONE;
        evcnt_next   = rel_evcnt_reg + EVCNT_ONE;
      end else if (ecr_cr_reg) begin
        evcnt_next = {EVCNT_W{1'b0}};
      end

      if (accept) begin
        bc_pend_next   = 1'b0;
        lost_pend_next = 1'b0;
      end else begin
        lost_pend_next = lost_pend_reg | lost_cmd | inj_lost_reg;
      end
    end
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      tag_cnt_reg   <= {TAG_W{1'b0}};
      evcnt_reg     <= {EVCNT_W{1'b0}};
      bc_pend_reg   <= 1'b0;
      lost_pend_reg <= 1'b0;
      trig_lost_reg <= 1'b0;
      tag_err_reg   <= 1'b0;
      req_err_reg   <= 1'b0;
      timeout_reg   <= 1'b0;
    end else begin
      tag_cnt_reg   <= tag_cnt_next;
      evcnt_reg     <= evcnt_next;
      bc_pend_reg   <= bc_pend_next;
      lost_pend_reg <= lost_pend_next;
      trig_lost_reg <= (ph_slot & lost_cmd) | (ph_req & inj_lost_reg);
      tag_err_reg   <= ph_slot & rel_reg & mismatch_reg;
      req_err_reg   <= ph_slot & req_seen_reg & ~req_ok_reg;
      timeout_reg   <= ph_slot & to_fire_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag-bus window
  // ---------------------------------------------------------------------------
  wire [ST_W-1:0] comp_state;
  wire            comp_queued;
  wire            push_now;

  // A window that completes unqueued enters the timeout order.
  assign comp_state = state_flat[comp_due_tag*ST_W+:ST_W];
  assign comp_queued = queued_vec[comp_due_tag] | (req_ok_reg & (req_slot_reg == comp_due_tag));
  assign push_now    = ph_slot & comp_due & (comp_state == `LROC_SLOT_PENDING) & ~comp_queued &
      ~clear_cr_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      push_reg     <= 1'b0;
      push_tag_reg <= {TAG_W{1'b0}};
    end else begin
      push_reg <= push_now | (push_reg & ~ph_push);
      if (push_now) begin
        push_tag_reg <= comp_due_tag;
      end
    end
  end

  lroc_trig_window u_window (
      .clk_per      (clk_per),
      .rst_per      (rst_per),
      .bx_phase     (bx_phase),
      .release_valid(rel_reg),
      .accept       (accept),
      .clear        (clear_cr_reg),
      .release_tag  (rel_tag_reg),
      .cfg_window   (cfg_window),
      .tb_valid     (tb_valid),
      .tb_tag       (tb_tag),
      .tb_offset    (tb_offset),
      .comp_due     (comp_due),
      .comp_due_tag (comp_due_tag),
      .comp_next    (comp_next),
      .comp_next_tag(comp_next_tag),
      .win_we       (win_we),
      .win_waddr    (win_waddr),
      .win_wdata    (win_wdata)
  );

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  genvar slot;
  generate
    for (slot = 0; slot < TAGS; slot = slot + 1) begin : g_slot
      localparam [TAG_W-1:0] SLOT_TAG = slot;

      reg  [ST_W-1:0] state_reg;
      reg  [ST_W-1:0] state_next;
      reg             queued_reg;
      reg             queued_next;
      reg             mreset_reg;
      reg             mreset_next;
      reg             free_pend_reg;
      reg             free_pend_next;
      wire            slot_free;

      always @* begin
        state_next     = state_reg;
        queued_next    = queued_reg;
        free_pend_next = (free_pend_reg & ~ph_done) | (ev_free & (head_tag == SLOT_TAG));

        // trailer handed over in the last crossing
        if (ph_done & free_pend_reg) begin
          state_next = `LROC_SLOT_FREE;
        end

        if (ph_slot) begin
          if (accept & (rel_tag_reg == SLOT_TAG)) begin
            state_next  = `LROC_SLOT_PENDING;
            queued_next = ~cfg_request_mode;
          end

          if (req_ok_reg & (req_slot_reg == SLOT_TAG)) begin
            queued_next = 1'b1;
            if (state_reg == `LROC_SLOT_TAGGED) begin
              state_next = `LROC_SLOT_REQUESTED;
            end
          end

          // a slot whose drain was written in the last crossing stays Reading
          if (comp_due & (comp_due_tag == SLOT_TAG) & (state_reg == `LROC_SLOT_PENDING)) begin
            state_next = queued_next ? `LROC_SLOT_REQUESTED : `LROC_SLOT_TAGGED;
          end

          if (to_fire_reg & (to_slot_reg == SLOT_TAG)) begin
            state_next = `LROC_SLOT_DROPPING;
          end

          if (drop_due & (drop_due_tag == SLOT_TAG)) begin
            state_next = `LROC_SLOT_FREE;
          end

          if (clear_cr_reg & ((state_next == `LROC_SLOT_PENDING) |
                              (state_next == `LROC_SLOT_TAGGED) |
                              (state_next == `LROC_SLOT_REQUESTED))) begin
            state_next = `LROC_SLOT_FREE;
          end
        end

        if (drain_go & ~cand_redrain & (cand_tag == SLOT_TAG)) begin
          state_next = `LROC_SLOT_READING;
        end

        if (state_next == `LROC_SLOT_FREE) begin
          queued_next = 1'b0;
        end

        // every event in the table during a matrix reset carries the flag
        if (ph_slot & accept & (rel_tag_reg == SLOT_TAG)) begin
          mreset_next = mrst_cross;
        end else begin
          mreset_next = mreset_reg | (rst_bx_per & (state_reg != `LROC_SLOT_FREE));
        end
      end

      always @(posedge clk_per) begin
        if (rst_per) begin
          state_reg     <= `LROC_SLOT_FREE;
          queued_reg    <= 1'b0;
          mreset_reg    <= 1'b0;
          free_pend_reg <= 1'b0;
        end else begin
          state_reg     <= state_next;
          queued_reg    <= queued_next;
          mreset_reg    <= mreset_next;
          free_pend_reg <= free_pend_next;
        end
      end

      assign slot_free                   = (state_reg == `LROC_SLOT_FREE);
      assign state_flat[slot*ST_W+:ST_W] = state_reg;
      assign free_vec[slot]              = slot_free;
      assign queued_vec[slot]            = queued_reg;
      assign mreset_vec[slot]            = mreset_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Drain and tag operation
  // ---------------------------------------------------------------------------
  // A queued slot may drain in the crossing in which the regions evaluate its
  // last tag-bus word, which is when its completion waits in the next stage.
  wire [ST_W-1:0] cand_state;
  wire            cand_ready;

  assign cand_state = state_flat[cand_tag*ST_W+:ST_W];
  assign cand_ready = cand_redrain | (cand_state == `LROC_SLOT_REQUESTED) |
      ((cand_state == `LROC_SLOT_PENDING) & comp_next & (comp_next_tag == cand_tag));

  lroc_trig_drain #(
      .N_COL(N_COL)
  ) u_drain (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .rst_bx_per  (rst_bx_per),
      .bx_phase    (bx_phase),
      .col_done    (col_done),
      .clear       (clear_cr_reg),
      .cand_avail  (cand_avail),
      .cand_ready  (cand_ready),
      .cand_tag    (cand_tag),
      .dropq_valid (dropq_valid),
      .dropq_tag   (dropq_tag),
      .s_cap_drop  (s_cap_drop),
      .build_tag   (head_tag),
      .drain_go    (drain_go),
      .drop_issue  (drop_issue),
      .drop_due    (drop_due),
      .drop_due_tag(drop_due_tag),
      .mrst_cross  (mrst_cross),
      .op          (op),
      .op_tag      (op_tag)
  );

  // ---------------------------------------------------------------------------
  // Busy, changed only at the crossing edge
  // ---------------------------------------------------------------------------
  wire [TAG_W-1:0] after_tag;

  assign after_tag = tag_cnt_reg + TAG_ONE;

  always @(posedge clk_per) begin
    if (rst_per) begin
      few_free_reg   <= 1'b0;
      next_taken_reg <= 1'b0;
      busy_reg       <= 1'b0;
    end else begin
      if (ph_cw) begin
        few_free_reg   <= ((free_vec & (free_vec - SLOT_ONE)) == {TAGS{1'b0}});
        next_taken_reg <= ~free_vec[tag_cnt_reg] | ~free_vec[after_tag];
      end
      if (ph_busy) begin
        busy_reg <= few_free_reg | next_taken_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request queue and builder port
  // ---------------------------------------------------------------------------
  wire enq_valid;
  wire [TAG_W-1:0] enq_tag;

  assign enq_valid = (ph_slot & accept & ~cfg_request_mode) | (ph_req & req_ok_reg & ~clear_cr_reg);
  assign enq_tag = ph_slot ? rel_tag_reg : req_slot_reg;

  lroc_trig_queue u_queue (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .rst_bx_per  (rst_bx_per),
      .enq_valid   (enq_valid),
      .enq_tag     (enq_tag),
      .trunc       (ph_slot & clear_cr_reg),
      .drain_start (drain_go),
      .cand_avail  (cand_avail),
      .cand_redrain(cand_redrain),
      .cand_tag    (cand_tag),
      .desc_we     (ph_slot & accept),
      .desc_waddr  (rel_tag_reg),
      .desc_wdata  (desc_wdata),
      .win_we      (win_we),
      .win_waddr   (win_waddr),
      .win_wdata   (win_wdata),
      .mreset_vec  (mreset_vec),
      .m_ev_valid  (m_ev_valid),
      .m_ev_desc   (m_ev_desc),
      .m_ev_ready  (m_ev_ready),
      .s_ev_done   (s_ev_done),
      .m_ev_close  (m_ev_close),
      .m_ev_mreset (m_ev_mreset),
      .head_tag    (head_tag),
      .ev_free     (ev_free)
  );

  // ---------------------------------------------------------------------------
  // Timeout order and waiting drops
  // ---------------------------------------------------------------------------
  lroc_trig_timeout u_timeout (
      .clk_per     (clk_per),
      .rst_per     (rst_per),
      .bx_phase    (bx_phase),
      .cfg_timeout (cfg_timeout),
      .flush       (ph_slot & clear_cr_reg),
      .pop         (ph_slot & to_fire_reg),
      .unlink_valid(ph_req & req_ok_reg & req_tagged_reg),
      .unlink_tag  (req_slot_reg),
      .push_valid  (ph_push & push_reg),
      .push_tag    (push_tag_reg),
      .due         (to_due),
      .head_tag    (to_head)
  );

  // At most 64 slots are Dropping, so the queue of drops never fills.
  lroc_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS),
      .AW   (TAG_W)
  ) u_dropq (
      .clk    (clk_per),
      .rst    (rst_per),
      .s_valid(ph_slot & to_fire_reg),
      .s_data (to_slot_reg),
      .s_ready(dropq_ready),
      .m_valid(dropq_valid),
      .m_data (dropq_tag),
      .m_ready(drop_issue),
      .level  (dropq_level)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire unused_ok;

  assign unused_ok = &{1'b0, dropq_ready, dropq_level};

  assign cw_trig   = {op_tag, op, tb_offset, tb_tag, tb_valid};
  assign busy      = busy_reg;
  assign trig_lost = trig_lost_reg;
  assign tag_err   = tag_err_reg;
  assign req_err   = req_err_reg;
  assign timeout   = timeout_reg;
  assign evcnt     = evcnt_reg;
  assign next_tag  = tag_cnt_reg;

endmodule
