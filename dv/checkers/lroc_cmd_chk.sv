// =============================================================================
// lroc_cmd_chk.sv : pulse, lock and addressing checks for lroc_cmd
// =============================================================================
`include "lroc_defs.vh"

module lroc_cmd_chk (
    input wire                     clk_per,
    input wire                     rst_per,
    input wire [`LROC_PHASE_W-1:0] bx_phase,
    input wire                     locked,
    input wire                     bad_frame,
    input wire                     m_trig_valid,
    input wire                     m_trig_first,
    input wire                     tags_checked,
    input wire                     m_req_valid,
    input wire                     clear,
    input wire                     bcr,
    input wire                     ecr,
    input wire                     inject,
    input wire                     m_reg_wr_valid,
    input wire                     m_reg_rd_valid,
    input wire [`LROC_RADDR_W-1:0] m_reg_addr,
    input wire [              2:0] acc_state,
    input wire [             31:0] ring,
    input wire                     lock_found,
    input wire [              1:0] lock_found_sel,
    input wire                     unlock,
    input wire                     abort,
    input wire                     execute,
    input wire                     data_ok,
    input wire [              3:0] code,
    input wire                     id_hit,
    input wire                     id_all,
    input wire                     acc_hit,
    input wire                     acc_all,
    input wire                     wr_done,
    input wire                     rd_done,
    input wire                     line_addr
);

  localparam [`LROC_PHASE_W-1:0] PHASE_BAD_2 = `LROC_PHASE_CMD + 4'd2;
  localparam [`LROC_PHASE_W-1:0] PHASE_BAD_3 = `LROC_PHASE_CMD + 4'd4;
  localparam [`LROC_PHASE_W-1:0] PHASE_DECODE = `LROC_PHASE_CMD - 4'd1;
  localparam [2:0] ACC_RD_ADDR = 3'd4;

  wire [7:0] pulses;
  wire       any_pulse;

  assign pulses = {
    m_trig_valid, m_req_valid, clear, bcr, ecr, inject, m_reg_wr_valid, m_reg_rd_valid
  };
  assign any_pulse = |pulses;

  // frame outcomes, valid in the decode cycle
  wire decode;
  wire lock_gain;
  wire code_done;

  assign decode    = (bx_phase == PHASE_DECODE);
  assign lock_gain = decode & ~locked & lock_found;
  assign code_done = decode & execute;

  // addressed commands at the end of their last frame
  wire req_done;
  wire clear_done;
  wire write_end;
  wire read_end;
  wire line_write;

  assign req_done = code_done & (code == `LROC_CODE_READ_REQ);
  assign clear_done = code_done & (code == `LROC_CODE_CLEAR);
  assign write_end = decode & wr_done;
  assign read_end = decode & rd_done;
  assign line_write = (m_reg_addr == `LROC_REG_LATENCY) | (m_reg_addr == `LROC_REG_INJ_CTRL) |
                      (m_reg_addr == `LROC_REG_INJ_DELAY) | (m_reg_addr == `LROC_REG_INJ_WIDTH);

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  reg [7:0] pulses_reg;
  reg       bad_reg;
  reg       bad_2_reg;
  reg       trig_seen_reg;
  reg       locked_cmd_reg;
  reg       first_seen_reg;
  reg       first_reg;
  reg       tags_checked_reg;

  always @(posedge clk_per) begin
    if (rst_per) begin
      pulses_reg       <= 8'd0;
      bad_reg          <= 1'b0;
      bad_2_reg        <= 1'b0;
      trig_seen_reg    <= 1'b0;
      locked_cmd_reg   <= 1'b0;
      first_seen_reg   <= 1'b0;
      first_reg        <= 1'b0;
      tags_checked_reg <= 1'b0;
    end else begin
      pulses_reg       <= pulses;
      bad_reg          <= bad_frame;
      first_seen_reg   <= first_seen_reg | m_trig_first;
      first_reg        <= m_trig_first;
      tags_checked_reg <= tags_checked;
      if (bx_phase == `LROC_PHASE_CMD) begin
        bad_2_reg      <= bad_frame;
        locked_cmd_reg <= locked;
      end else if (bx_phase == PHASE_BAD_2) begin
        bad_2_reg <= bad_frame;
      end
      if (bx_phase == `LROC_PHASE_LAST) trig_seen_reg <= 1'b0;
      else if (m_trig_valid) trig_seen_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // Registers start at random values, so the checks start one cycle after the
  // first reset. The disable condition is read after the edge's own updates,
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
  always @(posedge clk_per) begin
    if (!rst_per) begin
      assert (!any_pulse || (bx_phase == `LROC_PHASE_CMD));
      assert ((pulses & (pulses - 8'd1)) == 8'd0);
      assert ((pulses & pulses_reg) == 8'd0);
      assert (!any_pulse || locked);
      assert (!(m_trig_valid && trig_seen_reg));
      assert (!bad_frame || (bx_phase == `LROC_PHASE_CMD) || (bx_phase == PHASE_BAD_2) ||
              (bx_phase == PHASE_BAD_3));
      assert (!(bad_frame && bad_reg));
      assert (!bad_frame || (bx_phase == `LROC_PHASE_CMD) || bad_2_reg);
      assert (acc_state <= ACC_RD_ADDR);
      assert (!m_trig_first || m_trig_valid);
      assert (!(m_trig_first && first_seen_reg));
      assert (!tags_checked_reg || tags_checked);
      assert (tags_checked_reg || !tags_checked || first_reg);
      assert (!m_trig_valid || m_trig_first || tags_checked);
      assert (!(m_req_valid || clear) || id_hit);
      assert (!(m_reg_wr_valid || m_reg_rd_valid) || acc_hit);
      assert (!(m_reg_wr_valid && line_write) || acc_all);
      assert (!((bx_phase == `LROC_PHASE_CMD) && locked && locked_cmd_reg) || (ring == 32'd0));
    end
  end
`else
  a_cmd_phase :
  assert property (@(posedge clk_per) disable iff (check_off) any_pulse |-> (bx_phase == `LROC_PHASE_CMD))
  else $error("command pulse outside the command phase");

  a_cmd_one :
  assert property (@(posedge clk_per) disable iff (check_off) $onehot0(pulses))
  else $error("two command pulses in one cycle");

  a_cmd_width :
  assert property (@(posedge clk_per) disable iff (check_off) (pulses & pulses_reg) == 8'd0)
  else $error("command pulse longer than one cycle");

  a_cmd_locked :
  assert property (@(posedge clk_per) disable iff (check_off) any_pulse |-> locked)
  else $error("command executed while unlocked");

  a_one_trigger :
  assert property (@(posedge clk_per) disable iff (check_off) !(m_trig_valid && trig_seen_reg))
  else $error("second trigger in one crossing");

  a_bad_phase :
  assert property (@(posedge clk_per) disable iff (check_off)
      bad_frame |-> (bx_phase == `LROC_PHASE_CMD) || (bx_phase == PHASE_BAD_2) || (bx_phase == PHASE_BAD_3))
  else $error("dropped-frame pulse in a wrong phase");

  a_bad_width :
  assert property (@(posedge clk_per) disable iff (check_off) !(bad_frame && bad_reg))
  else $error("dropped-frame pulse longer than one cycle");

  a_bad_order :
  assert property (@(posedge clk_per) disable iff (check_off)
      bad_frame && (bx_phase != `LROC_PHASE_CMD) |-> bad_2_reg)
  else $error("later dropped-frame pulse without the earlier one");

  a_acc_state :
  assert property (@(posedge clk_per) disable iff (check_off) acc_state <= ACC_RD_ADDR)
  else $error("register access state out of range");

  a_first_valid :
  assert property (@(posedge clk_per) disable iff (check_off) m_trig_first |-> m_trig_valid)
  else $error("first-trigger flag without a trigger");

  a_first_once :
  assert property (@(posedge clk_per) disable iff (check_off) !(m_trig_first && first_seen_reg))
  else $error("second first-trigger flag since the reset");

  a_first_unchecked :
  assert property (@(posedge clk_per) disable iff (check_off)
      m_trig_valid && !tags_checked |-> m_trig_first)
  else $error("trigger released unchecked without the first-trigger flag");

  a_tags_checked_hold :
  assert property (@(posedge clk_per) disable iff (check_off) tags_checked_reg |-> tags_checked)
  else $error("tags-checked flag fell without a periphery reset");

  a_tags_checked_rise :
  assert property (@(posedge clk_per) disable iff (check_off)
      !tags_checked_reg && tags_checked |-> first_reg)
  else $error("tags-checked flag rose other than the cycle after the first trigger");

  a_addressed_command :
  assert property (@(posedge clk_per) disable iff (check_off) m_req_valid || clear |-> id_hit)
  else $error("read request or clear executed for another chip");

  a_addressed_access :
  assert property (@(posedge clk_per) disable iff (check_off)
      m_reg_wr_valid || m_reg_rd_valid |-> acc_hit)
  else $error("register access executed for another chip");

  a_line_broadcast :
  assert property (@(posedge clk_per) disable iff (check_off) m_reg_wr_valid && line_write |-> acc_all)
  else $error("line register written by an access to one chip");

  a_search_idle :
  assert property (@(posedge clk_per) disable iff (check_off)
      (bx_phase == `LROC_PHASE_CMD) && locked && locked_cmd_reg |-> (ring == 32'd0))
  else $error("alignment search still counting while locked");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_lock_gained :
  cover property (@(posedge clk_per) disable iff (check_off) lock_gain);

  c_lock_offset_0 :
  cover property (@(posedge clk_per) disable iff (check_off) lock_gain && (lock_found_sel == 2'd0));

  c_lock_offset_1 :
  cover property (@(posedge clk_per) disable iff (check_off) lock_gain && (lock_found_sel == 2'd1));

  c_lock_offset_2 :
  cover property (@(posedge clk_per) disable iff (check_off) lock_gain && (lock_found_sel == 2'd2));

  c_lock_offset_3 :
  cover property (@(posedge clk_per) disable iff (check_off) lock_gain && (lock_found_sel == 2'd3));

  c_unlock_bad_frames :
  cover property (@(posedge clk_per) disable iff (check_off) decode && unlock);

  // The reset itself is the event, so only the start-up condition disables it.
  c_unlock_reset :
  cover property (@(posedge clk_per) disable iff (!reset_done) rst_per && locked);

  c_write_abort :
  cover property (@(posedge clk_per) disable iff (check_off) decode && abort);

  c_code_trigger :
  cover property (@(posedge clk_per) disable iff (check_off)
      code_done && (code == `LROC_CODE_TRIGGER));

  c_code_read_req :
  cover property (@(posedge clk_per) disable iff (check_off)
      code_done && (code == `LROC_CODE_READ_REQ));

  c_code_clear :
  cover property (@(posedge clk_per) disable iff (check_off) code_done && (code == `LROC_CODE_CLEAR));

  c_code_bcr :
  cover property (@(posedge clk_per) disable iff (check_off) code_done && (code == `LROC_CODE_BCR));

  c_code_ecr :
  cover property (@(posedge clk_per) disable iff (check_off) code_done && (code == `LROC_CODE_ECR));

  c_code_reg_write :
  cover property (@(posedge clk_per) disable iff (check_off)
      code_done && (code == `LROC_CODE_REG_WRITE));

  c_code_reg_read :
  cover property (@(posedge clk_per) disable iff (check_off)
      code_done && (code == `LROC_CODE_REG_READ));

  c_code_inject :
  cover property (@(posedge clk_per) disable iff (check_off)
      code_done && (code == `LROC_CODE_INJECT));

  c_code_data :
  cover property (@(posedge clk_per) disable iff (check_off) decode && data_ok);

  c_code_sync :
  cover property (@(posedge clk_per) disable iff (check_off) code_done && (code == `LROC_CODE_SYNC));

  c_first_trigger :
  cover property (@(posedge clk_per) disable iff (check_off) m_trig_first);

  // own ID, another chip's ID and ID 15, for each addressed command
  c_read_req_own :
  cover property (@(posedge clk_per) disable iff (check_off) req_done && id_hit && !id_all);

  c_read_req_other :
  cover property (@(posedge clk_per) disable iff (check_off) req_done && !id_hit);

  c_read_req_all :
  cover property (@(posedge clk_per) disable iff (check_off) req_done && id_all);

  c_clear_own :
  cover property (@(posedge clk_per) disable iff (check_off) clear_done && id_hit && !id_all);

  c_clear_other :
  cover property (@(posedge clk_per) disable iff (check_off) clear_done && !id_hit);

  c_clear_all :
  cover property (@(posedge clk_per) disable iff (check_off) clear_done && id_all);

  c_write_own :
  cover property (@(posedge clk_per) disable iff (check_off)
      write_end && acc_hit && !acc_all && !line_addr);

  c_write_other :
  cover property (@(posedge clk_per) disable iff (check_off) write_end && !acc_hit);

  c_write_all :
  cover property (@(posedge clk_per) disable iff (check_off) write_end && acc_all);

  c_read_own :
  cover property (@(posedge clk_per) disable iff (check_off) read_end && acc_hit && !acc_all);

  c_read_other :
  cover property (@(posedge clk_per) disable iff (check_off) read_end && !acc_hit);

  c_read_all :
  cover property (@(posedge clk_per) disable iff (check_off) read_end && acc_all);

  c_abort_other :
  cover property (@(posedge clk_per) disable iff (check_off) decode && abort && !acc_hit);

  c_line_write_refused :
  cover property (@(posedge clk_per) disable iff (check_off)
      write_end && acc_hit && !acc_all && line_addr);
`endif

endmodule

bind lroc_cmd lroc_cmd_chk u_cmd_chk (
    .clk_per       (clk_per),
    .rst_per       (rst_per),
    .bx_phase      (bx_phase),
    .locked        (locked),
    .bad_frame     (bad_frame),
    .m_trig_valid  (m_trig_valid),
    .m_trig_first  (m_trig_first),
    .tags_checked  (tags_checked),
    .m_req_valid   (m_req_valid),
    .clear         (clear),
    .bcr           (bcr),
    .ecr           (ecr),
    .inject        (inject),
    .m_reg_wr_valid(m_reg_wr_valid),
    .m_reg_rd_valid(m_reg_rd_valid),
    .m_reg_addr    (m_reg_addr),
    .acc_state     (acc_state_reg),
    .ring          (ring_reg),
    .lock_found    (lock_found),
    .lock_found_sel(lock_found_sel),
    .unlock        (unlock),
    .abort         (abort),
    .execute       (execute),
    .data_ok       (data_ok),
    .code          (code),
    .id_hit        (id_hit_reg),
    .id_all        (id_all_reg),
    .acc_hit       (acc_hit_reg),
    .acc_all       (acc_all_reg),
    .wr_done       (wr_done),
    .rd_done       (rd_done),
    .line_addr     (line_addr)
);
