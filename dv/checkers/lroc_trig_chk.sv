// =============================================================================
// lroc_trig_chk.sv : order, busy, tag bus and handshake checks
// =============================================================================
`include "lroc_defs.vh"

// crossings a drain may stay open, and a slot Requested, for the read check
`ifndef LROC_DRAIN_BOUND
`define LROC_DRAIN_BOUND 2400
`endif
`ifndef LROC_READ_BOUND
`define LROC_READ_BOUND (`LROC_TAGS * (`LROC_DRAIN_BOUND + 2))
`endif

// crossings the builder may take over one offered event, and a slot Reading
`ifndef LROC_BUILD_BOUND
`define LROC_BUILD_BOUND 2400
`endif
`ifndef LROC_FREE_BOUND
`define LROC_FREE_BOUND (`LROC_TAGS * (`LROC_BUILD_BOUND + 2))
`endif

module lroc_trig_chk #(
    parameter N_COL       = `LROC_NCOL_CHIP,
    parameter DRAIN_BOUND = `LROC_DRAIN_BOUND,
    parameter READ_BOUND  = `LROC_READ_BOUND,
    parameter BUILD_BOUND = `LROC_BUILD_BOUND,
    parameter FREE_BOUND  = `LROC_FREE_BOUND
) (
    input wire                               clk_per,
    input wire                               rst_per,
    input wire                               rst_bx_per,
    input wire [          `LROC_PHASE_W-1:0] bx_phase,
    input wire                               s_trig_valid,
    input wire [            `LROC_TAG_W-1:0] s_trig_tag,
    input wire                               s_req_valid,
    input wire                               clear,
    input wire                               ecr,
    input wire                               inj_trig,
    input wire [                  N_COL-1:0] col_done,
    input wire [                       17:0] cw_trig,
    input wire                               tb_valid,
    input wire [            `LROC_TAG_W-1:0] tb_tag,
    input wire [                        2:0] op,
    input wire [            `LROC_TAG_W-1:0] op_tag,
    input wire                               m_ev_valid,
    input wire [            `LROC_EVD_W-1:0] m_ev_desc,
    input wire                               m_ev_ready,
    input wire                               s_ev_done,
    input wire                               s_cap_drop,
    input wire                               m_ev_close,
    input wire                               busy,
    input wire [            `LROC_TAG_W-1:0] next_tag,
    input wire [`LROC_TAGS*`LROC_SLOT_W-1:0] state_flat,
    input wire [             `LROC_TAGS-1:0] queued_vec,

    // queue, drain and window state for the read bound helpers
    input wire [  `LROC_TAG_W:0] wr_ptr,
    input wire [  `LROC_TAG_W:0] drain_ptr,
    input wire [  `LROC_TAG_W:0] start_ptr,
    input wire [  `LROC_TAG_W:0] build_ptr,
    input wire [`LROC_TAG_W-1:0] drain_ring  [`LROC_TAGS],
    input wire [`LROC_TAG_W-1:0] build_ring  [`LROC_TAGS],
    input wire                   ev_building,
    input wire [`LROC_TAG_W-1:0] head_tag,
    input wire                   drain_active,
    input wire [      N_COL-1:0] drain_seen,
    input wire                   win_active,
    input wire [`LROC_TAG_W-1:0] win_tag,
    input wire                   win_end,
    input wire [`LROC_TAG_W-1:0] win_end_tag,
    input wire                   win_next,
    input wire [`LROC_TAG_W-1:0] win_next_tag,
    input wire                   win_due,
    input wire [`LROC_TAG_W-1:0] win_due_tag
);

  localparam TAGS = `LROC_TAGS;
  localparam TAG_W = `LROC_TAG_W;
  localparam ST_W = `LROC_SLOT_W;
  localparam AGE_W = $clog2(READ_BOUND + 2);
  localparam [`LROC_PHASE_W-1:0] PH_FIRST = 4'd0;
  localparam [`LROC_PHASE_W-1:0] PH_DONE = `LROC_PHASE_COL_READ;
  localparam [TAG_W-1:0] TAG_ONE = 1;
  localparam [AGE_W-1:0] AGE_ONE = 1;
  localparam [AGE_W-1:0] AGE_MAX = READ_BOUND;
  localparam [AGE_W-1:0] DRAIN_MAX = DRAIN_BOUND;
  localparam BUILT_W = $clog2(FREE_BOUND + 2);
  localparam [BUILT_W-1:0] BUILT_ONE = 1;
  localparam [BUILT_W-1:0] BUILT_MAX = FREE_BOUND;
  localparam [BUILT_W-1:0] EVENT_MAX = BUILD_BOUND;

  // ---------------------------------------------------------------------------
  // Slot views
  // ---------------------------------------------------------------------------
  wire [TAGS-1:0] free_vec;
  wire [TAGS-1:0] dropping_vec;
  wire [TAGS-1:0] reading_vec;
  wire [TAGS-1:0] requested_vec;

  genvar slot;
  generate
    for (slot = 0; slot < TAGS; slot = slot + 1) begin : g_view
      assign free_vec[slot]      = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_FREE);
      assign dropping_vec[slot]  = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_DROPPING);
      assign reading_vec[slot]   = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_READING);
      assign requested_vec[slot] = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_REQUESTED);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  reg     [         TAGS-1:0] free_prev_reg;
  reg     [         TAGS-1:0] queued_prev_reg;
  reg     [         TAGS-1:0] emitted_reg;
  reg     [         TAGS-1:0] before_reg      [TAGS];
  reg                         rel_reg;
  reg     [        TAG_W-1:0] rel_tag_reg;
  reg                         hold_reg;
  reg     [  `LROC_EVD_W-1:0] desc_prev_reg;
  reg                         building_reg;
  reg                         busy_prev_reg;
  reg                         busy_exp_reg;
  reg     [             17:0] cw_prev_reg;
  reg     [`LROC_PHASE_W-1:0] phase_prev_reg;
  reg                         drain_open_reg;
  reg     [        N_COL-1:0] done_seen_reg;
  reg     [         TAGS-1:0] order_set;
  reg     [    TAGS*ST_W-1:0] state_prev_reg;
  reg     [        AGE_W-1:0] drain_age_reg;
  reg                         env_ok_reg;
  reg     [   TAGS*AGE_W-1:0] wait_reg;
  reg     [      BUILT_W-1:0] event_age_reg;
  reg                         build_ok_reg;
  reg     [ TAGS*BUILT_W-1:0] reading_age_reg;
  integer                     index;
  integer                     check;

  wire                        handshake;
  wire    [        TAG_W-1:0] ev_tag;
  wire    [        TAG_W-1:0] rel_tag_now;
  wire    [        TAG_W-1:0] after_tag;
  wire                        cw_written;
  wire                        cmd_pulse;

  assign handshake   = m_ev_valid & m_ev_ready;
  assign ev_tag      = m_ev_desc[`LROC_EVD_TAG];
  assign rel_tag_now = s_trig_valid ? s_trig_tag : next_tag;
  assign after_tag   = next_tag + TAG_ONE;
  assign cw_written  = (phase_prev_reg == `LROC_PHASE_CW);
  assign cmd_pulse   = s_trig_valid | s_req_valid | clear | ecr | inj_trig;

  always @* begin
    order_set = queued_vec & ~queued_prev_reg;
  end

  always @(posedge clk_per) begin
    if (rst_per) begin
      free_prev_reg   <= {TAGS{1'b1}};
      queued_prev_reg <= {TAGS{1'b0}};
      emitted_reg     <= {TAGS{1'b0}};
      rel_reg         <= 1'b0;
      rel_tag_reg     <= {TAG_W{1'b0}};
      hold_reg        <= 1'b0;
      desc_prev_reg   <= {`LROC_EVD_W{1'b0}};
      building_reg    <= 1'b0;
      busy_prev_reg   <= 1'b0;
      busy_exp_reg    <= 1'b0;
      cw_prev_reg     <= 18'd0;
      phase_prev_reg  <= `LROC_PHASE_LAST;
      drain_open_reg  <= 1'b0;
      done_seen_reg   <= {N_COL{1'b0}};
      state_prev_reg  <= {TAGS{`LROC_SLOT_FREE}};
      drain_age_reg   <= {AGE_W{1'b0}};
      env_ok_reg      <= 1'b1;
      wait_reg        <= {TAGS * AGE_W{1'b0}};
      event_age_reg   <= {BUILT_W{1'b0}};
      build_ok_reg    <= 1'b1;
      reading_age_reg <= {TAGS * BUILT_W{1'b0}};
      for (index = 0; index < TAGS; index = index + 1) begin
        before_reg[index] <= {TAGS{1'b0}};
      end
    end else begin
      free_prev_reg   <= free_vec;
      queued_prev_reg <= queued_vec;
      hold_reg        <= m_ev_valid & ~m_ev_ready;
      desc_prev_reg   <= m_ev_desc;
      busy_prev_reg   <= busy;
      cw_prev_reg     <= cw_trig;
      phase_prev_reg  <= bx_phase;

      // request order, bit a of row b set when a was queued before b
      for (index = 0; index < TAGS; index = index + 1) begin
        before_reg[index] <= order_set[index] ? (queued_vec & ~order_set) :
            (before_reg[index] & ~order_set);
      end
      emitted_reg <= (emitted_reg & queued_vec) | (handshake ? ({{TAGS - 1{1'b0}}, 1'b1} << ev_tag) : {TAGS{1'b0}});

      // released trigger of the crossing
      if (bx_phase == `LROC_PHASE_LAST) begin
        rel_reg <= 1'b0;
      end else if (s_trig_valid | inj_trig) begin
        rel_reg     <= 1'b1;
        rel_tag_reg <= rel_tag_now;
      end

      if (handshake) begin
        building_reg <= 1'b1;
      end else if (s_ev_done) begin
        building_reg <= 1'b0;
      end

      // busy rule from the table at the end of the crossing
      if (bx_phase == `LROC_PHASE_LAST) begin
        busy_exp_reg <= ($countones(~free_vec) >=
                         `LROC_BUSY_SLOTS) | ~free_vec[next_tag] | ~free_vec[after_tag];
      end

      // drains, one at a time
      if (cw_written & (op == `LROC_OP_DRAIN)) begin
        drain_open_reg <= 1'b1;
        done_seen_reg  <= {N_COL{1'b0}};
      end else if (rst_bx_per) begin
        drain_open_reg <= 1'b0;
        done_seen_reg  <= {N_COL{1'b0}};
      end else if ((bx_phase == PH_DONE) & drain_open_reg) begin
        if (&(done_seen_reg | col_done)) begin
          drain_open_reg <= 1'b0;
          done_seen_reg  <= {N_COL{1'b0}};
        end else begin
          done_seen_reg <= done_seen_reg | col_done;
        end
      end

      // crossings of the open drain, and of each slot in Requested
      state_prev_reg <= state_flat;
      if (cw_written & (op == `LROC_OP_DRAIN)) begin
        drain_age_reg <= {AGE_W{1'b0}};
      end else if ((bx_phase == PH_DONE) & drain_open_reg & (drain_age_reg <= DRAIN_MAX)) begin
        drain_age_reg <= drain_age_reg + AGE_ONE;
      end
      env_ok_reg <= env_ok_reg & ~rst_bx_per & (drain_age_reg <= DRAIN_MAX);
      for (index = 0; index < TAGS; index = index + 1) begin
        if (~requested_vec[index]) begin
          wait_reg[index*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        end else if ((bx_phase == PH_FIRST) & (wait_reg[index*AGE_W+:AGE_W] <= AGE_MAX)) begin
          wait_reg[index*AGE_W+:AGE_W] <= wait_reg[index*AGE_W+:AGE_W] + AGE_ONE;
        end
      end

      // crossings of the event offered or being built, and of each slot in Reading
      if (~m_ev_valid & ~building_reg) begin
        event_age_reg <= {BUILT_W{1'b0}};
      end else if ((bx_phase == PH_FIRST) & (event_age_reg <= EVENT_MAX)) begin
        event_age_reg <= event_age_reg + BUILT_ONE;
      end
      build_ok_reg <= build_ok_reg & (event_age_reg <= EVENT_MAX);
      for (index = 0; index < TAGS; index = index + 1) begin
        if (~reading_vec[index]) begin
          reading_age_reg[index*BUILT_W+:BUILT_W] <= {BUILT_W{1'b0}};
        end else if ((bx_phase == PH_FIRST) &
                     (reading_age_reg[index*BUILT_W+:BUILT_W] <= BUILT_MAX)) begin
          reading_age_reg[index*BUILT_W+:BUILT_W] <=
              reading_age_reg[index*BUILT_W+:BUILT_W] + BUILT_ONE;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Derived checks
  // ---------------------------------------------------------------------------
  reg [TAGS-1:0] order_ok;
  reg [TAGS-1:0] leave_ok;
  reg [TAGS-1:0] step_ok;
  reg [TAGS-1:0] wait_ok;
  reg [TAGS-1:0] free_ok;
  reg [ST_W-1:0] from;
  reg [ST_W-1:0] to;

  always @* begin
    for (check = 0; check < TAGS; check = check + 1) begin
      order_ok[check] = ~handshake | (check[TAG_W-1:0] == ev_tag) | ~queued_vec[check] | order_set[check] |
          emitted_reg[check] | ~before_reg[ev_tag][check];
      leave_ok[check] = ~free_prev_reg[check] | free_vec[check] |
          (rel_reg & (rel_tag_reg == check[TAG_W-1:0]));
      wait_ok[check] = (wait_reg[check*AGE_W+:AGE_W] <= AGE_MAX);
      free_ok[check] = (reading_age_reg[check*BUILT_W+:BUILT_W] <= BUILT_MAX);

      // slot steps of the specification
      from = state_prev_reg[check*ST_W+:ST_W];
      to = state_flat[check*ST_W+:ST_W];
      case (from)
        `LROC_SLOT_FREE: step_ok[check] = (to == `LROC_SLOT_FREE) | (to == `LROC_SLOT_PENDING);
        `LROC_SLOT_PENDING:
        step_ok[check] = (to == `LROC_SLOT_PENDING) | (to == `LROC_SLOT_TAGGED) |
            (to == `LROC_SLOT_REQUESTED) | (to == `LROC_SLOT_READING) | (to == `LROC_SLOT_FREE);
        `LROC_SLOT_TAGGED:
        step_ok[check] = (to == `LROC_SLOT_TAGGED) | (to == `LROC_SLOT_REQUESTED) |
            (to == `LROC_SLOT_DROPPING) | (to == `LROC_SLOT_FREE);
        `LROC_SLOT_REQUESTED:
        step_ok[check] = (to == `LROC_SLOT_REQUESTED) | (to == `LROC_SLOT_READING) |
            (to == `LROC_SLOT_FREE);
        `LROC_SLOT_READING: step_ok[check] = (to == `LROC_SLOT_READING) | (to == `LROC_SLOT_FREE);
        `LROC_SLOT_DROPPING: step_ok[check] = (to == `LROC_SLOT_DROPPING) | (to == `LROC_SLOT_FREE);
        default: step_ok[check] = 1'b0;
      endcase
    end
  end

  wire busy_ok;
  wire busy_edge_ok;
  wire tb_ok;
  wire op_ok;
  wire cw_hold_ok;
  wire drain_ok;
  wire done_ok;
  wire hold_ok;
  wire valid_ok;
  wire builder_ok;
  wire cmd_ok;

  assign busy_ok      = (bx_phase != PH_FIRST) | (phase_prev_reg != `LROC_PHASE_LAST) | (busy == busy_exp_reg);
  assign busy_edge_ok = (busy == busy_prev_reg) | (bx_phase == PH_FIRST);
  assign tb_ok = ~cw_written | ~tb_valid |
      ~(free_vec[tb_tag] | dropping_vec[tb_tag] | reading_vec[tb_tag]);
  assign op_ok = ~cw_written | (op == `LROC_OP_NONE) | (op == `LROC_OP_DROP_ALL) |
      (op == `LROC_OP_DROP_ALL_BUT) | ((op == `LROC_OP_DRAIN) & reading_vec[op_tag]) |
      ((op == `LROC_OP_DROP_ONE) & (reading_vec[op_tag] | dropping_vec[op_tag]));
  assign cw_hold_ok = cw_written | (cw_trig == cw_prev_reg);
  assign drain_ok = ~cw_written | (op != `LROC_OP_DRAIN) | ~drain_open_reg;
  assign done_ok      = (bx_phase != PH_DONE) | rst_bx_per | (col_done == {N_COL{1'b0}}) | drain_open_reg;
  assign hold_ok = ~hold_reg | (m_ev_valid & (m_ev_desc == desc_prev_reg));
  assign valid_ok = ~m_ev_valid | reading_vec[ev_tag];
  assign builder_ok = (~s_ev_done & ~s_cap_drop & ~m_ev_close) | building_reg;
  assign cmd_ok = ~cmd_pulse | (bx_phase == `LROC_PHASE_CMD);

  // ---------------------------------------------------------------------------
  // Slot proof invariants
  // ---------------------------------------------------------------------------
  // These relate the request queue, the timeout list and the drop stages to
  // the slot states, so that induction closes. They read the table's own
  // registers and arrays through upward references.
  localparam PTR_W = TAG_W + 1;
  localparam [PTR_W-1:0] PTR_MAX = TAGS;
  localparam [`LROC_PHASE_W-1:0] PH_DUE = 4'd2;
  localparam [`LROC_PHASE_W-1:0] PH_LOOK = 4'd3;
  localparam [`LROC_PHASE_W-1:0] PH_SLOT = 4'd4;
  localparam [`LROC_PHASE_W-1:0] PH_REQ = 4'd5;
  localparam [`LROC_PHASE_W-1:0] PH_PUSH = 4'd6;
  localparam [`LROC_PHASE_W-1:0] PH_CW = `LROC_PHASE_CW;
  localparam [`LROC_PHASE_W-1:0] PH_LAST = `LROC_PHASE_LAST;

  wire [ TAGS-1:0] free_pend_vec;
  wire [ TAGS-1:0] tagged_vec;
  wire [ TAGS-1:0] pending_vec;
  wire [TAG_W-1:0] next_link     [TAGS];
  wire [TAG_W-1:0] prev_link     [TAGS];
  wire [TAG_W-1:0] dropq_ring    [TAGS];

  generate
    for (slot = 0; slot < TAGS; slot = slot + 1) begin : g_inv_view
      assign free_pend_vec[slot] = lroc_trig.g_slot[slot].free_pend_reg;
      assign tagged_vec[slot]    = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_TAGGED);
      assign pending_vec[slot]   = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_PENDING);
      assign next_link[slot]     = lroc_trig.u_timeout.u_next.mem_reg[slot];
      assign prev_link[slot]     = lroc_trig.u_timeout.u_prev.mem_reg[slot];
      assign dropq_ring[slot]    = lroc_trig.u_dropq.u_ram.mem_reg[slot];
    end
  endgenerate

  // commands and lookups
  wire             cmd_trig_now;
  wire             inj_now;
  wire             req_now;
  wire             clear_now;
  wire [TAG_W-1:0] cmd_tag_now;
  wire             look_rel;
  wire [TAG_W-1:0] look_rel_tag;
  wire             look_rel_free;
  wire             look_req_ok;
  wire             look_req_tagged;
  wire [TAG_W-1:0] look_req_slot;
  wire             look_to_fire;
  wire [TAG_W-1:0] look_to_slot;
  wire             look_clear;
  wire             push_wait;
  wire [TAG_W-1:0] push_tag;
  wire             mrst_cross;

  assign cmd_trig_now    = lroc_trig.cmd_trig_reg;
  assign inj_now         = lroc_trig.inj_reg;
  assign req_now         = lroc_trig.req_reg;
  assign clear_now       = lroc_trig.clear_reg;
  assign cmd_tag_now     = lroc_trig.cmd_tag_reg;
  assign look_rel        = lroc_trig.rel_reg;
  assign look_rel_tag    = lroc_trig.rel_tag_reg;
  assign look_rel_free   = lroc_trig.rel_free_reg;
  assign look_req_ok     = lroc_trig.req_ok_reg;
  assign look_req_tagged = lroc_trig.req_tagged_reg;
  assign look_req_slot   = lroc_trig.req_slot_reg;
  assign look_to_fire    = lroc_trig.to_fire_reg;
  assign look_to_slot    = lroc_trig.to_slot_reg;
  assign look_clear      = lroc_trig.clear_cr_reg;
  assign push_wait       = lroc_trig.push_reg;
  assign push_tag        = lroc_trig.push_tag_reg;
  assign mrst_cross      = lroc_trig.mrst_cross;

  // request queue
  wire [PTR_W-1:0] q_wr;
  wire [PTR_W-1:0] q_start;
  wire [PTR_W-1:0] q_drain;
  wire [PTR_W-1:0] q_build;
  wire             q_building;
  wire             q_valid;
  wire [      1:0] q_settle;
  wire [TAG_W-1:0] q_head;
  wire [TAG_W-1:0] q_cand_tag;
  wire             q_cand_avail;
  wire             q_cand_redrain;

  assign q_wr           = lroc_trig.u_queue.wr_ptr_reg;
  assign q_start        = lroc_trig.u_queue.start_ptr_reg;
  assign q_drain        = lroc_trig.u_queue.drain_ptr_reg;
  assign q_build        = lroc_trig.u_queue.build_ptr_reg;
  assign q_building     = lroc_trig.u_queue.building_reg;
  assign q_valid        = lroc_trig.u_queue.valid_reg;
  assign q_settle       = lroc_trig.u_queue.settle_reg;
  assign q_head         = lroc_trig.u_queue.head_tag_reg;
  assign q_cand_tag     = lroc_trig.u_queue.cand_tag_reg;
  assign q_cand_avail   = lroc_trig.u_queue.cand_avail_reg;
  assign q_cand_redrain = lroc_trig.u_queue.cand_redrain_reg;

  // timeout list
  wire [ TAGS-1:0] t_member;
  wire [TAG_W-1:0] t_head;
  wire [TAG_W-1:0] t_tail;
  wire [  TAG_W:0] t_count;
  wire             t_due;
  wire [ TAGS-1:0] t_old;
  wire             t_enabled;

  assign t_member  = lroc_trig.u_timeout.member_reg;
  assign t_head    = lroc_trig.u_timeout.head_reg;
  assign t_tail    = lroc_trig.u_timeout.tail_reg;
  assign t_count   = lroc_trig.u_timeout.count_reg;
  assign t_due     = lroc_trig.u_timeout.due_reg;
  assign t_old     = lroc_trig.u_timeout.old_reg;
  assign t_enabled = lroc_trig.u_timeout.enabled;

  // An old head is due under any nonzero timeout, whatever its wait modulo the
  // crossing count, so the flag set in the due phase is checked in the next.
  reg  old_due_reg;
  wire old_due_ok;
  wire old_timeout;

  always @(posedge clk_per) begin
    if (rst_per) begin
      old_due_reg <= 1'b0;
    end else begin
      old_due_reg <= (bx_phase == PH_DUE) & t_enabled & (t_count != {TAG_W + 1{1'b0}}) &
          t_old[t_head];
    end
  end

  assign old_due_ok  = ~old_due_reg | t_due;
  assign old_timeout = (bx_phase == PH_SLOT) & look_to_fire & t_old[t_head];

  // drop queue and drop stages
  wire [TAG_W-1:0] d_rd;
  wire [TAG_W-1:0] d_wr;
  wire [  TAG_W:0] d_level;
  wire             d_a;
  wire [TAG_W-1:0] d_a_tag;
  wire             d_b;
  wire [TAG_W-1:0] d_b_tag;
  wire             d_due;
  wire [TAG_W-1:0] d_due_tag;

  assign d_rd      = lroc_trig.u_dropq.rd_addr_reg;
  assign d_wr      = lroc_trig.u_dropq.wr_addr_reg;
  assign d_level   = lroc_trig.u_dropq.level_reg;
  assign d_a       = lroc_trig.u_drain.drop_a_reg;
  assign d_a_tag   = lroc_trig.u_drain.drop_a_tag_reg;
  assign d_b       = lroc_trig.u_drain.drop_b_reg;
  assign d_b_tag   = lroc_trig.u_drain.drop_b_tag_reg;
  assign d_due     = lroc_trig.u_drain.drop_due_reg;
  assign d_due_tag = lroc_trig.u_drain.drop_due_tag_reg;

  reg                 inv_state_ok;
  reg                 inv_rel_ok;
  reg                 inv_list_ok;
  reg                 inv_member_ok;
  reg                 inv_drop_ok;
  reg                 inv_queue_ok;
  reg                 inv_emit_ok;
  reg     [PTR_W-1:0] q_len;
  reg     [PTR_W-1:0] q_started;
  reg     [PTR_W-1:0] q_redrain;
  reg     [ TAGS-1:0] q_seen;
  reg     [ TAGS-1:0] q_after;
  reg     [ TAGS-1:0] q_wait;
  reg     [TAG_W-1:0] q_index;
  reg     [TAG_W-1:0] q_tag;
  reg     [TAG_W-1:0] t_node;
  reg     [ TAGS-1:0] d_seen;
  reg     [TAG_W-1:0] d_index;
  reg     [TAG_W-1:0] d_tag;
  reg                 d_due_live;
  reg     [TAG_W-1:0] link;
  integer             slot_index;
  integer             pos;

  always @* begin
    link    = {TAG_W{1'b0}};
    t_node  = {TAG_W{1'b0}};
    d_index = {TAG_W{1'b0}};
    d_tag   = {TAG_W{1'b0}};
    q_index = {TAG_W{1'b0}};
    q_tag   = {TAG_W{1'b0}};

    // slot states and queued bits
    inv_state_ok = 1'b1;
    for (slot_index = 0; slot_index < TAGS; slot_index = slot_index + 1) begin
      case (state_flat[slot_index*ST_W+:ST_W])
        `LROC_SLOT_FREE, `LROC_SLOT_TAGGED, `LROC_SLOT_DROPPING:
        inv_state_ok = inv_state_ok & ~queued_vec[slot_index] & ~free_pend_vec[slot_index];
        `LROC_SLOT_PENDING: inv_state_ok = inv_state_ok & ~free_pend_vec[slot_index];
        `LROC_SLOT_REQUESTED:
        inv_state_ok = inv_state_ok & queued_vec[slot_index] & ~free_pend_vec[slot_index];
        `LROC_SLOT_READING: inv_state_ok = inv_state_ok & queued_vec[slot_index];
        default: inv_state_ok = 1'b0;
      endcase
    end

    // commands held for phase 3, released trigger of the crossing
    inv_rel_ok = ((bx_phase == PH_LOOK) | (~cmd_trig_now & ~inj_now & ~req_now & ~clear_now)) &
        ((bx_phase > `LROC_PHASE_CMD) | ~rel_reg);
    if (bx_phase == PH_LOOK) begin
      inv_rel_ok = inv_rel_ok & (rel_reg == (cmd_trig_now | inj_now)) &
          (~rel_reg | (rel_tag_reg == (cmd_trig_now ? cmd_tag_now : next_tag)));
    end
    if (bx_phase >= PH_SLOT) begin
      inv_rel_ok = inv_rel_ok & (rel_reg == look_rel) & (~rel_reg | (rel_tag_reg == look_rel_tag));
    end
    if (bx_phase == PH_SLOT) begin
      inv_rel_ok = inv_rel_ok & (~look_rel | ~look_rel_free | free_vec[look_rel_tag]);
    end

    // timeout list, one path from head to tail through the members
    inv_list_ok = (t_count == $countones(t_member)) &
        ((t_count == {TAG_W + 1{1'b0}}) | (t_member[t_head] & t_member[t_tail]));
    for (slot_index = 0; slot_index < TAGS; slot_index = slot_index + 1) begin
      if (t_member[slot_index] & (slot_index[TAG_W-1:0] != t_tail)) begin
        link = next_link[slot_index];
        inv_list_ok = inv_list_ok & t_member[link] & (link != t_head) &
            (link != slot_index[TAG_W-1:0]) &
            (prev_link[link] == slot_index[TAG_W-1:0]);
      end
      if (t_member[slot_index] & (slot_index[TAG_W-1:0] != t_head)) begin
        link = prev_link[slot_index];
        inv_list_ok = inv_list_ok & t_member[link] & (next_link[link] == slot_index[TAG_W-1:0]);
      end
    end
    t_node = t_head;
    for (pos = 1; pos < TAGS; pos = pos + 1) begin
      if (pos < t_count) begin
        inv_list_ok = inv_list_ok & (t_node != t_tail);
        t_node      = next_link[t_node];
      end
    end
    inv_list_ok   = inv_list_ok & ((t_count == {TAG_W + 1{1'b0}}) | (t_node == t_tail));

    // members are Tagged and unqueued, apart from a request taking effect
    inv_member_ok = ~t_due | (t_count != {TAG_W + 1{1'b0}});
    for (slot_index = 0; slot_index < TAGS; slot_index = slot_index + 1) begin
      if (t_member[slot_index]) begin
        inv_member_ok = inv_member_ok & ((tagged_vec[slot_index] & ~queued_vec[slot_index]) |
            ((bx_phase == PH_REQ) & look_req_ok & look_req_tagged &
             (look_req_slot == slot_index[TAG_W-1:0]) & requested_vec[slot_index]));
      end
    end
    if ((bx_phase == PH_SLOT) & look_to_fire) begin
      inv_member_ok = inv_member_ok & (look_to_slot == t_head) &
          (t_count != {TAG_W + 1{1'b0}}) & ~look_clear &
          ~(look_req_ok & (look_req_slot == look_to_slot));
    end
    if (push_wait) begin
      inv_member_ok = inv_member_ok & ((bx_phase == PH_REQ) | (bx_phase == PH_PUSH)) &
          tagged_vec[push_tag] & ~queued_vec[push_tag] & ~t_member[push_tag];
    end

    // each Dropping slot waits exactly once in the drop queue or stages
    d_seen = {TAGS{1'b0}};
    d_due_live = d_due & (bx_phase != PH_FIRST) & (bx_phase <= PH_SLOT);
    inv_drop_ok = (d_level <= PTR_MAX) & (d_wr == d_rd + d_level[TAG_W-1:0]) &
        (~d_a | (bx_phase > PH_CW) | (bx_phase == PH_FIRST));
    for (pos = 0; pos < TAGS; pos = pos + 1) begin
      d_index = d_rd + pos[TAG_W-1:0];
      d_tag   = dropq_ring[d_index];
      if (pos < d_level) begin
        inv_drop_ok   = inv_drop_ok & ~d_seen[d_tag];
        d_seen[d_tag] = 1'b1;
      end
    end
    if (d_a) begin
      inv_drop_ok     = inv_drop_ok & ~d_seen[d_a_tag];
      d_seen[d_a_tag] = 1'b1;
    end
    if (d_b) begin
      inv_drop_ok     = inv_drop_ok & ~d_seen[d_b_tag];
      d_seen[d_b_tag] = 1'b1;
    end
    if (d_due_live) begin
      inv_drop_ok       = inv_drop_ok & ~d_seen[d_due_tag];
      d_seen[d_due_tag] = 1'b1;
    end
    inv_drop_ok = inv_drop_ok & (d_seen == dropping_vec);

    // request queue from the builder pointer
    // Started events are Reading and the others wait. A builder may end an
    // event that it took in the last cycle of a matrix reset before the event
    // is drained again, so the drain pointer is bounded by the started pointer
    // only.
    q_len = q_wr - q_build;
    q_started = q_start - q_build;
    q_redrain = q_start - q_drain;
    inv_queue_ok = (q_len <= PTR_MAX) & (q_started <= q_len) & (q_redrain <= PTR_MAX) &
        (building_reg == q_building) &
        (~q_building | ((q_started != {PTR_W{1'b0}}) & (q_settle == 2'd0) & ~q_valid)) &
        (~q_valid | ((q_started != {PTR_W{1'b0}}) & (q_settle == 2'd0)));
    q_seen = {TAGS{1'b0}};
    for (pos = 0; pos < TAGS; pos = pos + 1) begin
      q_index = q_build[TAG_W-1:0] + pos[TAG_W-1:0];
      q_tag   = build_ring[q_index];
      if (pos < q_len) begin
        inv_queue_ok = inv_queue_ok & ~q_seen[q_tag] &
            (drain_ring[q_index] == q_tag) &
            ((pos < q_started) ? reading_vec[q_tag] : (pending_vec[q_tag] | requested_vec[q_tag]));
        q_seen[q_tag] = 1'b1;
      end
    end
    q_wait = {TAGS{1'b0}};
    if ((bx_phase == PH_REQ) & look_req_ok) q_wait[look_req_slot] = 1'b1;
    inv_queue_ok = inv_queue_ok & (q_seen == (queued_vec & ~free_pend_vec & ~q_wait));

    // head of the builder and candidate of the drain
    q_tag = build_ring[q_build[TAG_W-1:0]];
    if ((q_settle != 2'd2) & (q_len != {PTR_W{1'b0}}) &
        ((q_started != {PTR_W{1'b0}}) | ((bx_phase != PH_REQ) & (bx_phase != PH_PUSH)))) begin
      inv_queue_ok = inv_queue_ok & (q_head == q_tag);
    end
    if (q_valid) begin
      inv_queue_ok = inv_queue_ok & (ev_tag == q_tag);
    end
    if ((bx_phase == PH_CW) & ~mrst_cross) begin
      inv_queue_ok = inv_queue_ok &
          (q_cand_tag == drain_ring[q_drain[TAG_W-1:0]]) &
          (q_cand_avail == (q_drain != q_wr)) & (q_cand_redrain == (q_drain != q_start));
    end

    // emitted events, and request order along the queue
    inv_emit_ok = 1'b1;
    q_after     = {TAGS{1'b0}};
    for (pos = TAGS - 1; pos >= 0; pos = pos - 1) begin
      q_index = q_build[TAG_W-1:0] + pos[TAG_W-1:0];
      q_tag   = build_ring[q_index];
      if ((pos < q_len) & ~order_set[q_tag]) begin
        inv_emit_ok    = inv_emit_ok & ((before_reg[q_tag] & q_after) == {TAGS{1'b0}});
        q_after[q_tag] = 1'b1;
      end
    end
    for (slot_index = 0; slot_index < TAGS; slot_index = slot_index + 1) begin
      if (queued_vec[slot_index]) begin
        inv_emit_ok = inv_emit_ok & (emitted_reg[slot_index] == (free_pend_vec[slot_index] |
            (q_building & (q_head == slot_index[TAG_W-1:0]))));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // Registers start at random values, so the checks start one cycle after the
  // first reset. The slot-step and read checks also cover the first cycle
  // after a reset and are held off only until the first reset. The disable condition is read after the edge's own updates,
  // which is why the flag is delayed once more. The flags take an initial
  // value so that they are clear before the first edge.
  /* verilator lint_off PROCASSINIT */
  reg  reset_seen = 1'b0;
  reg  reset_done = 1'b0;
  /* verilator lint_on PROCASSINIT */
  wire check_off;

  always @(posedge clk_per) begin
    if (rst_per) reset_seen <= 1'b1;
    reset_done <= reset_seen;
  end

  assign check_off = rst_per | ~reset_done;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always @* begin
    if (!rst_per) begin
      f_order : assert (&order_ok);
      f_busy_rule : assert (busy_ok);
      f_busy_edge : assert (busy_edge_ok);
      f_tb_slot : assert (tb_ok);
      f_op_slot : assert (op_ok);
      f_leave_free : assert (&leave_ok);
      f_slot_step : assert (&step_ok);
      f_read_bound : assert (!env_ok_reg || (&wait_ok));
      f_free_bound : assert (!env_ok_reg || !build_ok_reg || (&free_ok));
      f_cw_hold : assert (cw_hold_ok);
      f_one_drain : assert (drain_ok);
      f_done_drain : assert (done_ok);
      f_ev_hold : assert (hold_ok);
      f_ev_reading : assert (valid_ok);
      f_builder : assert (builder_ok);
      assume (cmd_ok);

      // slot proof invariants
      f_slot_inv_state : assert (inv_state_ok);
      f_slot_inv_rel : assert (inv_rel_ok);
      f_slot_inv_list : assert (inv_list_ok);
      f_slot_inv_member : assert (inv_member_ok);
      f_slot_inv_drop : assert (inv_drop_ok);
      f_slot_inv_queue : assert (inv_queue_ok);
      f_slot_inv_emit : assert (inv_emit_ok);
      f_old_due : assert (old_due_ok);
    end
  end
`else
  a_order :
  assert property (@(posedge clk_per) disable iff (check_off) &order_ok)
  else $error("event emitted before an older request");

  a_busy_rule :
  assert property (@(posedge clk_per) disable iff (check_off) busy_ok)
  else $error("busy does not follow the slot table");

  a_busy_edge :
  assert property (@(posedge clk_per) disable iff (check_off) busy_edge_ok)
  else $error("busy changed inside a crossing");

  a_tb_slot :
  assert property (@(posedge clk_per) disable iff (check_off) tb_ok)
  else $error("tag bus carries the tag of a Free, Reading or Dropping slot");

  a_op_slot :
  assert property (@(posedge clk_per) disable iff (check_off) op_ok)
  else $error("tag operation for a slot in the wrong state");

  a_leave_free :
  assert property (@(posedge clk_per) disable iff (check_off) &leave_ok)
  else $error("slot left Free without a trigger");

  a_slot_step :
  assert property (@(posedge clk_per) disable iff (rst_per | ~reset_seen) &step_ok)
  else $error("slot took a step that the slot states do not allow");

  a_read_bound :
  assert property (@(posedge clk_per) disable iff (rst_per | ~reset_seen)
      !env_ok_reg || (&wait_ok))
  else $error("Requested slot not read within the bound");

  a_free_bound :
  assert property (@(posedge clk_per) disable iff (rst_per | ~reset_seen)
      !env_ok_reg || !build_ok_reg || (&free_ok))
  else $error("Reading slot not freed within the bound");

  a_cw_hold :
  assert property (@(posedge clk_per) disable iff (check_off) cw_hold_ok)
  else $error("control word changed outside its phase");

  a_one_drain :
  assert property (@(posedge clk_per) disable iff (check_off) drain_ok)
  else $error("drain written before every column finished");

  a_done_drain :
  assert property (@(posedge clk_per) disable iff (check_off) done_ok)
  else $error("column done without a drain");

  a_ev_hold :
  assert property (@(posedge clk_per) disable iff (check_off) hold_ok)
  else $error("event offer dropped or changed before it was taken");

  a_ev_reading :
  assert property (@(posedge clk_per) disable iff (check_off) valid_ok)
  else $error("event offered for a slot that is not Reading");

  a_builder :
  assert property (@(posedge clk_per) disable iff (check_off) builder_ok)
  else $error("builder pulse without an event being built");

  a_cmd_phase :
  assert property (@(posedge clk_per) disable iff (check_off) cmd_ok)
  else $error("command pulse outside the command phase");

  // slot proof invariants
  a_slot_inv_state :
  assert property (@(posedge clk_per) disable iff (check_off) inv_state_ok)
  else $error("slot state, queued bit and trailer flag disagree");

  a_slot_inv_rel :
  assert property (@(posedge clk_per) disable iff (check_off) inv_rel_ok)
  else $error("held commands or lookups disagree with the released trigger");

  a_slot_inv_list :
  assert property (@(posedge clk_per) disable iff (check_off) inv_list_ok)
  else $error("timeout list is not one path from head to tail");

  a_slot_inv_member :
  assert property (@(posedge clk_per) disable iff (check_off) inv_member_ok)
  else $error("timeout list holds a slot that is not Tagged and unqueued");

  a_slot_inv_drop :
  assert property (@(posedge clk_per) disable iff (check_off) inv_drop_ok)
  else $error("Dropping slot not waiting exactly once for its drop");

  a_slot_inv_queue :
  assert property (@(posedge clk_per) disable iff (check_off) inv_queue_ok)
  else $error("request queue disagrees with the slot states");

  a_slot_inv_emit :
  assert property (@(posedge clk_per) disable iff (check_off) inv_emit_ok)
  else $error("emitted flags or request order disagree with the queue");

  a_old_due :
  assert property (@(posedge clk_per) disable iff (check_off) old_due_ok)
  else $error("timeout list head marked old and not due");
`endif

  // ---------------------------------------------------------------------------
  // Read bound helpers
  // ---------------------------------------------------------------------------
  // Invariants of the slots, the request queue, the drain and the window that
  // the read bound proof needs for induction. They hold while env_ok_reg is
  // set, that is until the first matrix reset or late drain.
  localparam [PTR_W-1:0] PTR_TAGS = TAGS;

  wire    [ TAGS-1:0] undrained_vec;
  wire    [PTR_W-1:0] undrained_count;
  wire    [PTR_W-1:0] drained_count;
  reg     [ TAGS-1:0] slot_ok;
  reg     [ TAGS-1:0] window_ok;
  reg     [ TAGS-1:0] undrained_seen;
  reg     [ TAGS-1:0] drained_seen;
  reg                 ring_ok;
  reg     [PTR_W-1:0] position;
  reg     [TAG_W-1:0] ring_tag;
  integer             entry;

  assign undrained_vec   = queued_vec & (pending_vec | requested_vec);
  assign undrained_count = wr_ptr - drain_ptr;
  assign drained_count   = drain_ptr - build_ptr;

  // Slots whose trailer was handed over wait in Reading for the next phase 0.
  reg [TAGS-1:0] freeing_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      freeing_reg <= {TAGS{1'b0}};
    end else begin
      freeing_reg <= (freeing_reg & {TAGS{bx_phase != PH_FIRST}}) |
          ((s_ev_done & ev_building) ? ({{TAGS - 1{1'b0}}, 1'b1} << head_tag) : {TAGS{1'b0}});
    end
  end

  // slot states, queued bits and open windows
  always @* begin
    for (entry = 0; entry < TAGS; entry = entry + 1) begin
      slot_ok[entry] = (state_flat[entry*ST_W+:ST_W] <= `LROC_SLOT_DROPPING) &
          (~(requested_vec[entry] | reading_vec[entry]) | queued_vec[entry]) &
          (~(free_vec[entry] | tagged_vec[entry] | dropping_vec[entry]) | ~queued_vec[entry]);
      window_ok[entry] = ~pending_vec[entry] |
          (win_active & (win_tag == entry[TAG_W-1:0])) |
          (win_end & (win_end_tag == entry[TAG_W-1:0])) |
          (win_next & (win_next_tag == entry[TAG_W-1:0])) |
          (win_due & (win_due_tag == entry[TAG_W-1:0]));
    end
  end

  // Queue entries from the drain pointer on are the undrained slots, each
  // once. Those between the builder and the drain pointer are Reading. The
  // two copies of the ring agree on every entry in use.
  always @* begin
    ring_ok        = 1'b1;
    undrained_seen = {TAGS{1'b0}};
    drained_seen   = {TAGS{1'b0}};
    for (entry = 0; entry < TAGS; entry = entry + 1) begin
      position = build_ptr + entry[PTR_W-1:0];
      ring_tag = build_ring[position[TAG_W-1:0]];
      if (entry[PTR_W-1:0] < (wr_ptr - build_ptr)) begin
        ring_ok = ring_ok & (drain_ring[position[TAG_W-1:0]] == ring_tag);
      end
      if (entry[PTR_W-1:0] < drained_count) begin
        ring_ok = ring_ok & reading_vec[ring_tag];
        drained_seen = drained_seen | ({{TAGS - 1{1'b0}}, 1'b1} << ring_tag);
      end

      position = drain_ptr + entry[PTR_W-1:0];
      ring_tag = drain_ring[position[TAG_W-1:0]];
      if (entry[PTR_W-1:0] < undrained_count) begin
        ring_ok = ring_ok & undrained_vec[ring_tag];
        undrained_seen = undrained_seen | ({{TAGS - 1{1'b0}}, 1'b1} << ring_tag);
      end
    end
  end

  wire queue_ok;
  wire builder_head_ok;
  wire drain_state_ok;

  // A read request queues its slot in phase 4 and enters the queue in phase 5.
  wire [PTR_W-1:0] undrained_seen_count;
  wire [PTR_W-1:0] drained_seen_count;
  wire [PTR_W-1:0] undrained_slot_count;

  assign undrained_seen_count = $countones(undrained_seen);
  assign drained_seen_count   = $countones(drained_seen);
  assign undrained_slot_count = $countones(undrained_vec);

  assign queue_ok = ring_ok & (drain_ptr == start_ptr) &
      ((wr_ptr - build_ptr) <= PTR_TAGS) & (drained_count <= (wr_ptr - build_ptr)) &
      (undrained_seen_count == undrained_count) & (drained_seen_count == drained_count) &
      (reading_vec == (drained_seen | freeing_reg)) &
      ((drained_seen & freeing_reg) == {TAGS{1'b0}}) &
      ((bx_phase == PH_REQ) | (undrained_slot_count == undrained_count));
  assign builder_head_ok = (ev_building == building_reg) & ~(ev_building & m_ev_valid) &
      (~(ev_building | m_ev_valid) |
       ((drained_count != {PTR_W{1'b0}}) & (head_tag == build_ring[build_ptr[TAG_W-1:0]])));
  assign drain_state_ok =
      (drain_active == (drain_open_reg | (cw_written & (op == `LROC_OP_DRAIN)))) &
      (drain_seen == done_seen_reg) & (drain_open_reg | (done_seen_reg == {N_COL{1'b0}}));

`ifdef FORMAL
  always @* begin
    if (!rst_per && env_ok_reg) begin
      f_read_slot : assert (&slot_ok);
      f_read_window : assert (&window_ok);
      f_read_queue : assert (queue_ok);
      f_read_head : assert (builder_head_ok);
      f_read_drain : assert (drain_state_ok);
    end
  end
`else
  a_read_slot :
  assert property (@(posedge clk_per) disable iff (check_off | ~env_ok_reg) &slot_ok)
  else $error("slot state and queued bit disagree");

  a_read_window :
  assert property (@(posedge clk_per) disable iff (check_off | ~env_ok_reg) &window_ok)
  else $error("Pending slot without an open or completing window");

  a_read_queue :
  assert property (@(posedge clk_per) disable iff (check_off | ~env_ok_reg) queue_ok)
  else $error("request queue disagrees with the queued slots");

  a_read_head :
  assert property (@(posedge clk_per) disable iff (check_off | ~env_ok_reg) builder_head_ok)
  else $error("builder head is not the oldest drained slot");

  a_read_drain :
  assert property (@(posedge clk_per) disable iff (check_off | ~env_ok_reg) drain_state_ok)
  else $error("drain state disagrees with the control words");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_busy_last_slot :
  cover property (@(posedge clk_per) disable iff (check_off)
      busy && ($countones(free_vec) == 1));

  c_tag_wrap :
  cover property (@(posedge clk_per) disable iff (check_off) s_trig_valid && (&s_trig_tag));

  c_clear_in_flight :
  cover property (@(posedge clk_per) disable iff (check_off) clear && !(&free_vec));

  c_ecr_in_flight :
  cover property (@(posedge clk_per) disable iff (check_off) ecr && !(&free_vec));

  c_cap_drop :
  cover property (@(posedge clk_per) disable iff (check_off) s_cap_drop);

  c_old_timeout :
  cover property (@(posedge clk_per) disable iff (check_off) old_timeout);
`endif

endmodule

bind lroc_trig lroc_trig_chk #(
    .N_COL(N_COL)
) u_trig_chk (
    .clk_per     (clk_per),
    .rst_per     (rst_per),
    .rst_bx_per  (rst_bx_per),
    .bx_phase    (bx_phase),
    .s_trig_valid(s_trig_valid),
    .s_trig_tag  (s_trig_tag),
    .s_req_valid (s_req_valid),
    .clear       (clear),
    .ecr         (ecr),
    .inj_trig    (inj_trig),
    .col_done    (col_done),
    .cw_trig     (cw_trig),
    .tb_valid    (tb_valid),
    .tb_tag      (tb_tag),
    .op          (op),
    .op_tag      (op_tag),
    .m_ev_valid  (m_ev_valid),
    .m_ev_desc   (m_ev_desc),
    .m_ev_ready  (m_ev_ready),
    .s_ev_done   (s_ev_done),
    .s_cap_drop  (s_cap_drop),
    .m_ev_close  (m_ev_close),
    .busy        (busy),
    .next_tag    (next_tag),
    .state_flat  (state_flat),
    .queued_vec  (queued_vec),
    .wr_ptr      (u_queue.wr_ptr_reg),
    .drain_ptr   (u_queue.drain_ptr_reg),
    .start_ptr   (u_queue.start_ptr_reg),
    .build_ptr   (u_queue.build_ptr_reg),
    .drain_ring  (u_queue.u_drain_ring.mem_reg),
    .build_ring  (u_queue.u_build_ring.mem_reg),
    .ev_building (u_queue.building_reg),
    .head_tag    (head_tag),
    .drain_active(u_drain.active_reg),
    .drain_seen  (u_drain.seen_reg),
    .win_active  (u_window.active_reg),
    .win_tag     (u_window.tag_reg),
    .win_end     (u_window.end_reg),
    .win_end_tag (u_window.end_tag_reg),
    .win_next    (comp_next),
    .win_next_tag(comp_next_tag),
    .win_due     (comp_due),
    .win_due_tag (comp_due_tag)
);
