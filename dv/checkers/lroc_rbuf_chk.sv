// =============================================================================
// lroc_rbuf_chk.sv : region buffer entry and drain assertions
// =============================================================================
`include "lroc_defs.vh"

module lroc_rbuf_chk (
    input logic                                          clk_bx,
    input logic                                          rst,
    input logic                                          flush,
    input logic                                          masked,
    input logic [                     `LROC_STAMP_W-1:0] latency_eff,
    input logic                                          tb_valid,
    input logic [                       `LROC_TAG_W-1:0] tb_tag,
    input logic [                    `LROC_OFFSET_W-1:0] tb_offset,
    input logic [                                   2:0] op,
    input logic [                       `LROC_TAG_W-1:0] op_tag,
    input logic                                          stamp_valid_reg,
    input logic [                     `LROC_STAMP_W-1:0] stamp_reg,
    input logic [                       `LROC_MAP_W-1:0] hit_map,
    input logic [              `LROC_PIX_PER_REGION-1:0] tot_we,
    input logic [  `LROC_PIX_PER_REGION*`LROC_TOT_W-1:0] tot_value,
    input logic [`LROC_PIX_PER_REGION*`LROC_ENTRY_W-1:0] tot_entry,
    input logic [                     `LROC_ENTRIES-1:0] hit_reg,
    input logic [                     `LROC_ENTRIES-1:0] tagged_reg,
    input logic [                     `LROC_ENTRIES-1:0] free_view,
    input logic [                     `LROC_STAMP_W-1:0] key_reg        [       `LROC_ENTRIES],
    input logic [         `LROC_ENTRIES*`LROC_TOT_W-1:0] tot_reg        [`LROC_PIX_PER_REGION],
    input logic                                          drain_active,
    input logic [                       `LROC_TAG_W-1:0] drain_tag,
    input logic                                          drain_req,
    input logic                                          drain_grant,
    input logic [                    `LROC_RECORD_W-1:0] drain_record,
    input logic [                      `LROC_LOSS_W-1:0] loss,
    input logic [                      `LROC_LOSS_W-1:0] dropped
);

  localparam int ENTRIES = `LROC_ENTRIES;
  localparam int PIXELS = `LROC_PIX_PER_REGION;
  localparam int TOT_W = `LROC_TOT_W;
  localparam int RECORD_W = `LROC_RECORD_W;
  localparam int COUNT_W = `LROC_LOSS_W + 1;

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // The checks start one crossing after the first reset, because the reset
  // reaches the region through a register that starts at a random value. The
  // disable condition is read after the edge's own updates, so a flag set by
  // the reset of this edge would enable a check of the state sampled before
  // it. The flags take an initial value so that they are clear before the
  // first edge.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic reset_done = 1'b0;
  logic check_off;

  always @(posedge clk_bx) begin
    if (rst) reset_seen <= 1'b1;
    reset_done <= reset_seen;
  end
  /* verilator lint_on PROCASSINIT */

  assign check_off = rst || !reset_done;

  // ---------------------------------------------------------------------------
  // Decoded entries
  // ---------------------------------------------------------------------------
  logic [ ENTRIES-1:0] free_vec;
  logic [ ENTRIES-1:0] hit_vec;
  logic [ ENTRIES-1:0] tagged_vec;
  logic [ ENTRIES-1:0] legal_vec;
  logic [ ENTRIES-1:0] lower_free;
  logic [ ENTRIES-1:0] free_first;
  logic                hit_keep;
  logic [ ENTRIES-1:0] candidate_vec;
  logic [ ENTRIES-1:0] candidate_first;
  logic [RECORD_W-1:0] record_vec      [ENTRIES];
  logic [  PIXELS-1:0] map_vec         [ENTRIES];
  logic [RECORD_W-1:0] expected_record;
  logic [ COUNT_W-1:0] hit_count;
  logic [ COUNT_W-1:0] tagged_count;
  logic                keep;
  logic                hit_try;
  logic                tb_drop;
  logic [`LROC_STAMP_W-1:0] expire_stamp;
  logic [`LROC_STAMP_W-1:0] tb_key;
  logic [ ENTRIES-1:0] expire_vec;
  logic [ ENTRIES-1:0] window_vec;
  logic [ ENTRIES-1:0] grant_vec;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic [1:0] state;
      logic [PIXELS*TOT_W-1:0] tots;

      state = {tagged_reg[e], hit_reg[e]};
      for (int p = 0; p < PIXELS; p++) begin
        tots[p*TOT_W+:TOT_W] = tot_reg[p][e*TOT_W+:TOT_W];
        map_vec[e][p] = (tot_reg[p][e*TOT_W+:TOT_W] != '0);
      end
      free_vec[e] = (state == `LROC_ENTRY_FREE);
      hit_vec[e] = (state == `LROC_ENTRY_HIT);
      tagged_vec[e] = (state == `LROC_ENTRY_TAGGED);
      legal_vec[e] = free_vec[e] | hit_vec[e] | tagged_vec[e];
      candidate_vec[e] = tagged_vec[e] && (key_reg[e][`LROC_TAG_W-1:0] == drain_tag);
      record_vec[e] = {map_vec[e], tots, key_reg[e][`LROC_TAG_W+:`LROC_OFFSET_W]};
    end

    lower_free = '0;
    candidate_first = '0;
    expected_record = '0;
    for (int e = 1; e < ENTRIES; e++) lower_free[e] = lower_free[e-1] | free_vec[e-1];
    free_first = free_vec & ~lower_free;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (candidate_vec[e]) begin
        candidate_first = '0;
        candidate_first[e] = 1'b1;
        expected_record = record_vec[e];
      end
    end

    // entries in the trigger window of this crossing
    keep = !rst && !flush && !masked;
    hit_try = (|hit_map) && stamp_valid_reg && keep;
    expire_stamp = stamp_reg - latency_eff;
    tb_key = '0;
    tb_key[`LROC_TAG_W+`LROC_OFFSET_W-1:0] = {tb_offset, tb_tag};
    tb_drop = (op == `LROC_OP_DROP_ALL) || ((op == `LROC_OP_DROP_ONE) && (op_tag == tb_tag)) ||
        ((op == `LROC_OP_DROP_ALL_BUT) && (op_tag != tb_tag));
    for (int e = 0; e < ENTRIES; e++) begin
      expire_vec[e] = hit_vec[e] && (key_reg[e] == expire_stamp);
      window_vec[e] = expire_vec[e] && tb_valid && keep;
    end
    grant_vec = candidate_first & {ENTRIES{drain_grant && drain_req}};

    // a region hit that is not counted as lost must be stored
    hit_keep = (|hit_map) && stamp_valid_reg && !flush && !masked && (loss == '0);

    hit_count = '0;
    tagged_count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      hit_count = hit_count + COUNT_W'(hit_vec[e]);
      tagged_count = tagged_count + COUNT_W'(tagged_vec[e]);
    end
  end

  // ---------------------------------------------------------------------------
  // Granted entries
  // ---------------------------------------------------------------------------
  // An entry granted by the drain stays marked until it holds a new hit. A
  // marked entry that is Tagged could be granted a second time.
  logic [ENTRIES-1:0] granted_reg;

  always_ff @(posedge clk_bx) begin
    if (rst) granted_reg <= '0;
    else granted_reg <= (granted_reg & ~hit_vec) | grant_vec;
  end

`ifndef FORMAL
  // ---------------------------------------------------------------------------
  // Per-crossing properties
  // ---------------------------------------------------------------------------
  a_state_legal :
  assert property (@(posedge clk_bx) disable iff (check_off) &legal_vec)
  else $error("entry in an illegal state (free and tagged)");

  a_drain_record :
  assert property (@(posedge clk_bx) disable iff (check_off)
      drain_req |-> (|candidate_vec) && (drain_record == expected_record))
  else $error("drain record is not the lowest Tagged entry of the drain tag");

  a_drain_req :
  assert property (@(posedge clk_bx) disable iff (check_off)
      drain_req == (drain_active && !masked && !flush && (|candidate_vec)))
  else $error("drain request does not match the Tagged entries");

  a_loss_range :
  assert property (@(posedge clk_bx) disable iff (check_off)
      (COUNT_W'(loss) <= hit_count + 1) &&
      (COUNT_W'(loss) + COUNT_W'(dropped) <= hit_count + tagged_count + 1))
  else $error("loss or dropped count out of range");

  a_free_view :
  assert property (@(posedge clk_bx) disable iff (check_off)
      (free_view & (hit_vec | tagged_vec)) == '0)
  else $error("allocation sees a Hit or Tagged entry as free");

  a_grant_once :
  assert property (@(posedge clk_bx) disable iff (check_off) (granted_reg & tagged_vec) == '0)
  else $error("granted entry Tagged again without a new hit");

  a_drop_count :
  assert property (@(posedge clk_bx) disable iff (check_off)
      keep |=> $past(
      dropped
  ) == $countones(
      $past(tagged_vec & ~grant_vec) & free_vec
  ) + $countones(
      $past(window_vec) & free_vec
  ))
  else $error("dropped count differs from the Tagged entries freed without a grant");

  a_loss_count :
  assert property (@(posedge clk_bx) disable iff (check_off)
      keep |=> $past(
      loss
  ) == $countones(
      $past(hit_vec & ~expire_vec) & free_vec
  ) + ($past(hit_try) && ($past(free_vec) & hit_vec) == '0))
  else $error("loss count differs from the Hit entries freed early and the hit lost");

  a_masked_silent :
  assert property (@(posedge clk_bx) disable iff (check_off)
      (masked || flush) |-> (loss == '0) && (dropped == '0) && !drain_req)
  else $error("masked or flushed region counted or requested");

  for (genvar p = 0; p < PIXELS; p++) begin : g_pixel
    a_tot_code :
    assert property (@(posedge clk_bx) disable iff (check_off)
        tot_we[p] |-> (tot_value[p*TOT_W+:TOT_W] != '0))
    else $error("pixel %0d writes ToT code 0", p);
  end

  // ---------------------------------------------------------------------------
  // Transitions
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_alloc_valid :
    assert property (@(posedge clk_bx) disable iff (check_off)
        (free_vec[e] && !stamp_valid_reg) |=> !hit_vec[e])
    else $error("entry %0d allocated while the stamp is invalid", e);

    a_alloc_lowest :
    assert property (@(posedge clk_bx) disable iff (check_off)
        (free_vec[e] && lower_free[e]) |=> !hit_vec[e])
    else $error("entry %0d allocated above a free entry", e);

    a_alloc_entry :
    assert property (@(posedge clk_bx) disable iff (check_off)
        (hit_keep && free_first[e]) |=>
        hit_vec[e] &&
        (map_vec[e] == $past(
        hit_map
    )) && (key_reg[e] == $past(
        stamp_reg
    )))
    else $error("region hit not stored in entry %0d with its map and stamp", e);

    a_tagged_no_hit :
    assert property (@(posedge clk_bx) disable iff (check_off) tagged_vec[e] |=> !hit_vec[e])
    else $error("Tagged entry %0d became Hit", e);

    a_grant_free :
    assert property (@(posedge clk_bx) disable iff (check_off)
        (drain_grant && drain_req && candidate_first[e]) |=> free_vec[e])
    else $error("granted entry %0d not Free in the next crossing", e);

    a_tag_window :
    assert property (@(posedge clk_bx) disable iff (check_off)
        (!tagged_vec[e] && !window_vec[e]) |=> !tagged_vec[e])
    else $error("entry %0d tagged outside its window", e);

    a_tag_taken :
    assert property (@(posedge clk_bx) disable iff (check_off)
        (window_vec[e] && !tb_drop) |=> tagged_vec[e] && (key_reg[e] == $past(
        tb_key
    )))
    else $error("entry %0d in the window not tagged with the tag bus", e);

    a_tag_dropped :
    assert property (@(posedge clk_bx) disable iff (check_off)
        (window_vec[e] && tb_drop) |=> free_vec[e])
    else $error("entry %0d tagged and dropped in one crossing not freed", e);

    for (genvar other = e + 1; other < ENTRIES; other++) begin : g_pair
      a_alloc_one :
      assert property (@(posedge clk_bx) disable iff (check_off)
          (free_vec[e] && free_vec[other]) |=> !(hit_vec[e] && hit_vec[other]))
      else $error("entries %0d and %0d allocated in one crossing", e, other);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // A pixel counter that still runs in the crossing its entry expires
  logic [PIXELS-1:0] tot_running;

  always_comb begin
    for (int p = 0; p < PIXELS; p++) begin
      int entry;
      entry = int'(tot_entry[p*`LROC_ENTRY_W+:`LROC_ENTRY_W]);
      tot_running[p] = (tot_value[p*TOT_W+:TOT_W] != '0) && !tot_we[p] && (entry < ENTRIES) &&
          expire_vec[entry];
    end
  end

  c_expiry_five_tagged :
  cover property (@(posedge clk_bx) disable iff (check_off)
      (|window_vec) && (tagged_count == COUNT_W'(ENTRIES - 1)));

  c_tot_at_expiry :
  cover property (@(posedge clk_bx) disable iff (check_off) |tot_running);

  c_buffer_full :
  cover property (@(posedge clk_bx) disable iff (check_off)
      hit_count + tagged_count == COUNT_W'(ENTRIES));

  c_hit_lost :
  cover property (@(posedge clk_bx) disable iff (check_off) loss != '0);

  c_tagged_dropped :
  cover property (@(posedge clk_bx) disable iff (check_off) dropped != '0);

  c_drain_grant :
  cover property (@(posedge clk_bx) disable iff (check_off) |grant_vec);

`else
  // ---------------------------------------------------------------------------
  // Immediate forms for the proof
  // ---------------------------------------------------------------------------
  // The previous crossing is kept in shadow registers, so every transition
  // check is one expression on the current crossing.
  logic                     past_ok = 1'b0;
  logic                     rst_q;
  logic                     stamp_valid_q;
  logic [      ENTRIES-1:0] free_q;
  logic [      ENTRIES-1:0] lower_free_q;
  logic [      ENTRIES-1:0] tagged_q;
  logic [      ENTRIES-1:0] grant_q;
  logic [      ENTRIES-1:0] store_q;
  logic [  `LROC_MAP_W-1:0] hit_map_q;
  logic [`LROC_STAMP_W-1:0] stamp_q;
  logic [      ENTRIES-1:0] store_ok;
  logic [      ENTRIES-1:0] alloc_vec;
  logic [      COUNT_W-1:0] alloc_count;
  logic [      ENTRIES-1:0] hit_q;
  logic [      ENTRIES-1:0] expire_q;
  logic [      ENTRIES-1:0] window_q;
  logic                     keep_q;
  logic                     hit_try_q;
  logic                     tb_drop_q;
  logic [`LROC_STAMP_W-1:0] tb_key_q;
  logic [ `LROC_LOSS_W-1:0] loss_q;
  logic [ `LROC_LOSS_W-1:0] dropped_q;
  logic [      ENTRIES-1:0] taken_ok;
  logic [      COUNT_W-1:0] drop_expect;
  logic [      COUNT_W-1:0] loss_expect;

  always_ff @(posedge clk_bx) begin
    past_ok       <= 1'b1;
    rst_q         <= rst;
    stamp_valid_q <= stamp_valid_reg;
    free_q        <= free_vec;
    lower_free_q  <= lower_free;
    tagged_q      <= tagged_vec;
    grant_q       <= grant_vec;
    store_q       <= free_first & {ENTRIES{hit_keep && (|free_vec)}};
    hit_map_q     <= hit_map;
    stamp_q       <= stamp_reg;
    hit_q         <= hit_vec;
    expire_q      <= expire_vec;
    window_q      <= window_vec;
    keep_q        <= keep;
    hit_try_q     <= hit_try;
    tb_drop_q     <= tb_drop;
    tb_key_q      <= tb_key;
    loss_q        <= loss;
    dropped_q     <= dropped;
  end

  always_comb begin
    alloc_vec   = free_q & hit_vec;
    alloc_count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      alloc_count = alloc_count + COUNT_W'(alloc_vec[e]);
      store_ok[e] = hit_vec[e] && (map_vec[e] == hit_map_q) && (key_reg[e] == stamp_q);
      taken_ok[e] = !window_q[e] || tb_drop_q || (tagged_vec[e] && (key_reg[e] == tb_key_q));
    end

    // frees expected from the previous crossing
    drop_expect = '0;
    loss_expect = COUNT_W'(hit_try_q && (alloc_vec == '0));
    for (int e = 0; e < ENTRIES; e++) begin
      drop_expect = drop_expect + COUNT_W'(tagged_q[e] && !grant_q[e] && free_vec[e]) +
          COUNT_W'(window_q[e] && free_vec[e]);
      loss_expect = loss_expect + COUNT_W'(hit_q[e] && !expire_q[e] && free_vec[e]);
    end
  end

  // The region writes only nonzero ToT codes, since code 0 marks a pixel
  // that did not fire.
  always_comb begin
    if (!past_ok) assume (rst);
    for (int p = 0; p < PIXELS; p++) begin
      if (tot_we[p]) assume (tot_value[p*TOT_W+:TOT_W] != '0);
    end
  end

  always_comb begin
    if (past_ok && !rst) begin
      f_state_legal : assert (&legal_vec);
      f_free_view : assert ((free_view & (hit_vec | tagged_vec)) == '0);
      f_grant_once : assert ((granted_reg & tagged_vec) == '0);
      f_drain_record :
      assert (!drain_req || ((|candidate_vec) && (drain_record == expected_record)));
      f_drain_req : assert (drain_req == (drain_active && !masked && !flush && (|candidate_vec)));
      f_loss_range :
      assert ((COUNT_W'(loss) <= hit_count + 1) &&
              (COUNT_W'(loss) + COUNT_W'(dropped) <= hit_count + tagged_count + 1));
      f_masked_silent :
      assert (!(masked || flush) || ((loss == '0) && (dropped == '0) && !drain_req));
    end
  end

  always_comb begin
    if (past_ok && !rst_q && !rst) begin
      f_alloc_valid : assert (stamp_valid_q || (alloc_vec == '0));
      f_alloc_lowest : assert ((alloc_vec & lower_free_q) == '0);
      f_alloc_entry : assert ((store_q & ~store_ok) == '0);
      f_tagged_no_hit : assert ((tagged_q & hit_vec) == '0);
      f_grant_free : assert ((grant_q & ~free_vec) == '0);
      f_alloc_one : assert (alloc_count <= 1);
      f_tag_window : assert ((tagged_vec & ~tagged_q & ~window_q) == '0);
      f_tag_taken : assert (&taken_ok);
      f_tag_dropped : assert ((window_q & {ENTRIES{tb_drop_q}} & ~free_vec) == '0);
    end
    if (past_ok && !rst_q && !rst && keep_q) begin
      f_drop_count : assert (COUNT_W'(dropped_q) == drop_expect);
      f_loss_count : assert (COUNT_W'(loss_q) == loss_expect);
    end
  end

`ifdef LROC_FORMAL_COVER
  // reachability of the proofs' cases
  always_comb begin
    if (past_ok && !rst) begin
      c_tagged : cover (|window_vec && !tb_drop);
      c_grant : cover (|grant_vec);
      c_dropped : cover (dropped != '0);
      c_loss : cover (loss != '0);
      c_full : cover (hit_count == COUNT_W'(ENTRIES));
    end
  end
`endif
`endif

endmodule

bind lroc_rbuf lroc_rbuf_chk u_rbuf_chk (
    .clk_bx         (clk_bx),
    .rst            (rst),
    .flush          (flush),
    .masked         (masked),
    .latency_eff    (latency_eff),
    .tb_valid       (tb_valid),
    .tb_tag         (tb_tag),
    .tb_offset      (tb_offset),
    .op             (op),
    .op_tag         (op_tag),
    .stamp_valid_reg(stamp_valid_reg),
    .stamp_reg      (stamp_reg),
    .hit_map        (hit_map),
    .tot_we         (tot_we),
    .tot_value      (tot_value),
    .tot_entry      (tot_entry),
    .hit_reg        (hit_reg),
    .tagged_reg     (tagged_reg),
    .free_view      (free_vec),
    .key_reg        (key_reg),
    .tot_reg        (tot_reg),
    .drain_active   (drain_active),
    .drain_tag      (drain_tag),
    .drain_req      (drain_req),
    .drain_grant    (drain_grant),
    .drain_record   (drain_record),
    .loss           (loss),
    .dropped        (dropped)
);
