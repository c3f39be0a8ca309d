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

module lroc_trig_chk #(
    parameter N_COL       = `LROC_NCOL_CHIP,
    parameter DRAIN_BOUND = `LROC_DRAIN_BOUND,
    parameter READ_BOUND  = `LROC_READ_BOUND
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
    input wire [             `LROC_TAGS-1:0] queued_vec
);

  localparam TAGS = `LROC_TAGS;
  localparam TAG_W = `LROC_TAG_W;
  localparam ST_W = `LROC_SLOT_W;
  localparam ORDER_W = 8;
  localparam AGE_W = $clog2(READ_BOUND + 2);
  localparam [`LROC_PHASE_W-1:0] PH_FIRST = 4'd0;
  localparam [TAG_W-1:0] TAG_ONE = 1;
  localparam [ORDER_W-1:0] ORDER_ONE = 1;
  localparam [AGE_W-1:0] AGE_ONE = 1;
  localparam [AGE_W-1:0] AGE_MAX = READ_BOUND;
  localparam [AGE_W-1:0] DRAIN_MAX = DRAIN_BOUND;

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
      assign free_vec[slot]     = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_FREE);
      assign dropping_vec[slot] = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_DROPPING);
      assign reading_vec[slot]  = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_READING);
      assign requested_vec[slot] = (state_flat[slot*ST_W+:ST_W] == `LROC_SLOT_REQUESTED);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  reg     [         TAGS-1:0] free_prev_reg;
  reg     [         TAGS-1:0] queued_prev_reg;
  reg     [         TAGS-1:0] emitted_reg;
  reg     [ ORDER_W*TAGS-1:0] order_reg;
  reg     [      ORDER_W-1:0] order_cnt_reg;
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
      order_reg       <= {ORDER_W * TAGS{1'b0}};
      order_cnt_reg   <= {ORDER_W{1'b0}};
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
    end else begin
      free_prev_reg   <= free_vec;
      queued_prev_reg <= queued_vec;
      hold_reg        <= m_ev_valid & ~m_ev_ready;
      desc_prev_reg   <= m_ev_desc;
      busy_prev_reg   <= busy;
      cw_prev_reg     <= cw_trig;
      phase_prev_reg  <= bx_phase;

      // request order, one number per queued slot
      for (index = 0; index < TAGS; index = index + 1) begin
        if (order_set[index]) begin
          order_reg[index*ORDER_W+:ORDER_W] <= order_cnt_reg;
        end
      end
      if (order_set != {TAGS{1'b0}}) begin
        order_cnt_reg <= order_cnt_reg + ORDER_ONE;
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
      end else if ((bx_phase == PH_FIRST) & drain_open_reg) begin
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
      end else if ((bx_phase == PH_FIRST) & drain_open_reg & (drain_age_reg <= DRAIN_MAX)) begin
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
    end
  end

  // ---------------------------------------------------------------------------
  // Derived checks
  // ---------------------------------------------------------------------------
  reg [TAGS-1:0] order_ok;
  reg [TAGS-1:0] leave_ok;
  reg [TAGS-1:0] step_ok;
  reg [TAGS-1:0] wait_ok;
  reg [ORDER_W-1:0] age;
  reg [ST_W-1:0] from;
  reg [ST_W-1:0] to;

  always @* begin
    for (check = 0; check < TAGS; check = check + 1) begin
      age = order_reg[ev_tag*ORDER_W+:ORDER_W] - order_reg[check*ORDER_W+:ORDER_W];
      order_ok[check] = ~handshake | (check[TAG_W-1:0] == ev_tag) | ~queued_vec[check] | order_set[check] |
          emitted_reg[check] |
          (age == {ORDER_W{1'b0}}) | age[ORDER_W-1];
      leave_ok[check] = ~free_prev_reg[check] | free_vec[check] |
          (rel_reg & (rel_tag_reg == check[TAG_W-1:0]));
      wait_ok[check] = (wait_reg[check*AGE_W+:AGE_W] <= AGE_MAX);

      // slot steps of the specification
      from = state_prev_reg[check*ST_W+:ST_W];
      to = state_flat[check*ST_W+:ST_W];
      case (from)
        `LROC_SLOT_FREE:      step_ok[check] = (to == `LROC_SLOT_FREE) | (to == `LROC_SLOT_PENDING);
        `LROC_SLOT_PENDING:
        step_ok[check] = (to == `LROC_SLOT_PENDING) | (to == `LROC_SLOT_TAGGED) |
            (to == `LROC_SLOT_REQUESTED) | (to == `LROC_SLOT_READING) | (to == `LROC_SLOT_FREE);
        `LROC_SLOT_TAGGED:
        step_ok[check] = (to == `LROC_SLOT_TAGGED) | (to == `LROC_SLOT_REQUESTED) |
            (to == `LROC_SLOT_DROPPING) | (to == `LROC_SLOT_FREE);
        `LROC_SLOT_REQUESTED:
        step_ok[check] = (to == `LROC_SLOT_REQUESTED) | (to == `LROC_SLOT_READING) |
            (to == `LROC_SLOT_FREE);
        `LROC_SLOT_READING:   step_ok[check] = (to == `LROC_SLOT_READING) | (to == `LROC_SLOT_FREE);
        `LROC_SLOT_DROPPING:  step_ok[check] = (to == `LROC_SLOT_DROPPING) | (to == `LROC_SLOT_FREE);
        default:              step_ok[check] = 1'b0;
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
  assign done_ok      = (bx_phase != PH_FIRST) | rst_bx_per | (col_done == {N_COL{1'b0}}) | drain_open_reg;
  assign hold_ok = ~hold_reg | (m_ev_valid & (m_ev_desc == desc_prev_reg));
  assign valid_ok = ~m_ev_valid | reading_vec[ev_tag];
  assign builder_ok = (~s_ev_done & ~s_cap_drop & ~m_ev_close) | building_reg;
  assign cmd_ok = ~cmd_pulse | (bx_phase == `LROC_PHASE_CMD);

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
      f_cw_hold : assert (cw_hold_ok);
      f_one_drain : assert (drain_ok);
      f_done_drain : assert (done_ok);
      f_ev_hold : assert (hold_ok);
      f_ev_reading : assert (valid_ok);
      f_builder : assert (builder_ok);
      assume (cmd_ok);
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

  a_cw_hold :
  assert property (@(posedge clk_per) disable iff (check_off) cw_hold_ok)
  else $error("control word changed outside phase 8");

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
    .queued_vec  (queued_vec)
);
