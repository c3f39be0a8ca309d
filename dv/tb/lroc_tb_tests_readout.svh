// =============================================================================
// lroc_tb_tests_readout.svh : windows, read requests, busy and timeout tests
// =============================================================================

// -----------------------------------------------------------------------------
// Readout test base
// -----------------------------------------------------------------------------
// Triggers are planned in time order, so the k-th trigger sent carries tag
// k mod 64 unless the controller withholds one.
virtual class lroc_readout_test extends lroc_test;
  int      sent_tags = 0;
  bit      short_run = 1'b0;
  lroc_rng rng;

  function new(string name);
    super.new(name);
    short_run = $test$plusargs("SHORT");
    if (short_run) quiet_length = 20;
  endfunction

  // A short run, for the full matrix, reads back only the counters of
  // refused requests, timeouts, lost triggers and region losses.
  virtual function void end_reads(int from);
    int list[$];
    if (!short_run) begin
      super.end_reads(env.read(`LROC_REG_CNT_BUSY, from) + 15);
      return;
    end
    list = '{`LROC_REG_CNT_REQERR, `LROC_REG_CNT_TIMEOUT, `LROC_REG_CNT_LOST};
    for (int c = 0; c < n_col(); c++)
      if (env.model.cnt[`LROC_REG_CNT_LOSS0+c].total() > 0) list.push_back(`LROC_REG_CNT_LOSS0 + c);
    foreach (list[k]) from = env.read(list[k], from) + 15;
  endfunction

  function void start_rng();
    rng = new(env.sensor.rng.next());
  endfunction

  function int trig(int t);
    env.trigger(t);
    sent_tags++;
    return (sent_tags - 1) % `LROC_TAGS;
  endfunction

  function int frame_start(int from);
    return env.ctrl.slot_first(env.ctrl.first_slot_from(from));
  endfunction

  // read request in the first free frame from a crossing; returns its effect
  function int request(int tag, int from);
    return env.request(tag, from);
  endfunction

  // read request taking effect in exactly crossing r
  function void request_at(int tag, int r);
    int effect;
    effect = request(tag, r - LROC_CMD_EFFECT);
    if (effect != r)
      lroc_report::error($sformatf("test: request for tag %0d takes effect in %0d, not %0d", tag,
                                   effect, r));
  endfunction

  // first trigger crossing from a crossing whose request r = t + offset can
  // be sent in a frame of its own
  function int aligned(int from, int offset);
    int t;
    t = from;
    while (frame_start(t + offset - LROC_CMD_EFFECT) != t + offset - LROC_CMD_EFFECT) t++;
    return t;
  endfunction

  // one hit per crossing from first to last, each in a pixel of its own
  function void hit_span(int first, int last, int row_base);
    for (int h = first; h <= last; h++) begin
      int i;
      i = h - first;
      env.hit((2 * i + 1) % (8 * n_col()), (row_base + i) % 192, h, 2);
    end
  endfunction

  // A trigger frame whose tag was last held by an event not yet received is
  // dropped from the plan, because the crossing in which that slot became
  // Free is not seen at the ports.
  function void hold_reused_tag(int first);
    int          slot;
    lroc_trigger holder;
    slot = env.ctrl.first_slot_from(first);
    if (env.ctrl.slot_first(slot) != first || !env.ctrl.plan.exists(slot)) return;
    if (env.ctrl.plan[slot].code != `LROC_CODE_TRIGGER) return;
    holder = env.model.slot_holder[env.ctrl.tag];
    if (holder == null || holder.cleared) return;
    if (holder.received && holder.received_at < first - 1) return;
    if (!holder.received && env.model.slot_free_hi(holder) < first - 1) return;
    lroc_report::info($sformatf("test holds the trigger frame of crossing %0d, tag %0d in use",
                                first, env.ctrl.tag));
    env.ctrl.plan.delete(slot);
  endfunction

  function void shuffle(ref int list[$]);
    for (int k = list.size() - 1; k > 0; k--) begin
      int j;
      int v;
      j       = rng.below(k + 1);
      v       = list[k];
      list[k] = list[j];
      list[j] = v;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Windows of 2 to 4 crossings, offsets and overlapping windows
// -----------------------------------------------------------------------------
class lroc_test_windows extends lroc_readout_test;
  function new();
    super.new("windows");
    budget = 5000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    latency = 20;
    h       = env.setup(latency);
    for (int w = 2; w <= 4; w++) begin
      d = env.write(`LROC_REG_WINDOW, w - 1, h + 10);
      t = frame_start(env.max2(d + 4, h + latency + 2));

      // every offset, one crossing outside on each side
      hit_span(t - latency - 1, t - latency + w, 10 * w);
      void'(trig(t));

      // pair of triggers, the newer one in the second crossing of the window
      t = frame_start(t + 40);
      hit_span(t - latency - 1, t + 1 - latency + w, 10 * w + 50);
      void'(trig(t));
      void'(trig(t + 1));

      // the newer one in the last crossing of the window, in the next frame
      t = frame_start(t + 40) + 3;
      hit_span(t - latency - 1, t + w - 1 - latency + w, 10 * w + 100);
      void'(trig(t));
      void'(trig(t + w - 1));
      h = t + 60;
    end

    // four-crossing window: effective windows 2 and 4, 1, 2 and 4, 1 1 1 4
    t = frame_start(h);
    hit_span(t - latency - 1, t + 2 - latency + 4, 5);
    void'(trig(t));
    void'(trig(t + 2));
    t = frame_start(t + 40);
    hit_span(t - latency - 1, t + 3 - latency + 4, 45);
    void'(trig(t));
    void'(trig(t + 1));
    void'(trig(t + 3));
    t = frame_start(t + 40);
    hit_span(t - latency - 1, t + 3 - latency + 4, 85);
    env.sensor.cluster(12, 180, t + 3 - latency + 3, 3, 4);
    for (int k = 0; k < 4; k++) void'(trig(t + k));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Request mode: random request order and refused requests
// -----------------------------------------------------------------------------
class lroc_test_request_order extends lroc_readout_test;
  function new();
    super.new("request_order");
    budget = 5000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    int from;
    int order[$];
    latency = 30;
    start_rng();
    h = env.setup(latency, 2);
    d = env.write(`LROC_REG_MODE, 1, h);
    t = frame_start(d + latency + 4);

    // twelve events with a cluster in both crossings of the window
    for (int k = 0; k < 12; k++) begin
      int col;
      int row;
      col = rng.below(8 * n_col() - 1);
      row = rng.below(191);
      env.sensor.cluster(col, row, t - latency, 1 + rng.below(6), 2);
      env.sensor.cluster((col + 5) % (8 * n_col() - 1), (row + 7) % 191, t - latency + 1,
                         1 + rng.below(6), 3);
      order.push_back(trig(t));
      t += 24;
    end

    // a request for a Free tag, then the events in random order with random
    // gaps, the third one requested twice
    from = request(40, t);
    shuffle(order);
    foreach (order[k]) begin
      from = request(order[k], from + rng.range(2, 40));
      if (k == 2) from = request(order[k], from - LROC_CMD_EFFECT + 1);
    end

    // an event already read, and a request in automatic mode
    from = request(order[0], from + 200);
    d    = env.write(`LROC_REG_MODE, 0, from + 20);
    t    = frame_start(d + 8);
    env.hit(3, 3, t - latency, 2);
    void'(request(trig(t), t + 4));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Request mode: requests while the window is open
// -----------------------------------------------------------------------------
// A four-crossing window of trigger t is Pending from t + 5 and complete in
// t + 10. Requests take effect in t + 6 to t + 13, and one before the
// release is refused.
class lroc_test_request_pending extends lroc_readout_test;
  function new();
    super.new("request_pending");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int base;
    latency = 30;
    h = env.setup(latency, 4);
    d = env.write(`LROC_REG_MODE, 1, h);
    base = frame_start(d + latency + 8);
    for (int c = 0; c < 8; c++) begin
      int t;
      int tag;
      int frame;
      frame = frame_start(base);
      t     = frame + c % 4;
      hit_span(t - latency - 1, t - latency + 4, 12 * c);
      env.hit(14, 150 + c, t - latency + 3, 5);
      tag = trig(t);
      request_at(tag, frame + 4 * (1 + c / 4) + LROC_CMD_EFFECT);
      base = frame + 48;
    end

    // refused before the release, queued by a later request
    begin
      int t;
      int tag;
      int frame;
      frame = frame_start(base);
      t     = frame + 2;
      hit_span(t - latency, t - latency + 3, 120);
      tag = trig(t);
      request_at(tag, frame - 4 + LROC_CMD_EFFECT);
      void'(request(tag, t + 30));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Request mode: the crossing a requested drain reaches the regions
// -----------------------------------------------------------------------------
// A full region of six Tagged entries gets one entry back when one of its
// events is drained. A drain grant evaluated in x frees the entry for a hit
// of x - 1, so of two probe hits in x - 2 and x - 1 the first is lost and the
// second stored. A Tagged slot requested in r is drained from r + 1, and a
// slot requested while Pending from the crossing after its tag-bus word.
class lroc_test_request_drain extends lroc_readout_test;
  function new();
    super.new("request_drain");
    budget = 2000;
  endfunction

  // six hits of one region, each selected by a trigger of its own
  function void fill_region(int col, int row, int h0, int count, ref int tags[$]);
    for (int k = 0; k < count; k++) begin
      env.hit(col + k % 2, row + (k / 2) % 2, h0 + 2 * k, 1);
      tags.push_back(trig(h0 + 2 * k + latency));
    end
  endfunction

  virtual function void build();
    int h;
    int d;
    int r;
    int t;
    int probe;
    int tags[$];
    int late[$];
    latency = 40;
    h = env.setup(latency);
    d = env.write(`LROC_REG_MODE, 1, h);
    d = env.write(`LROC_REG_TIMEOUT, 0, d);
    h = env.max2(d + 2, h);

    // Tagged slot requested in r: grant in r + 1, probes in r - 1 and r
    fill_region(2, 20, h + 4, 6, tags);
    r = frame_start(h + 4 + 10 + latency + 20) + LROC_CMD_EFFECT;
    request_at(tags[0], r);
    env.hit(3, 21, r - 1, 1);
    env.hit(2, 21, r, 1);
    probe = trig(r + latency);

    // Pending slot requested in t + 6, the crossing of its tag-bus word:
    // grant in t + 7, probes in t + 5 and t + 6
    t = frame_start(r + latency + 40) + 3;
    fill_region(12, 80, t - latency - 10, 5, late);
    env.hit(12, 80, t - latency, 1);
    late.push_back(trig(t));
    request_at(late[$], t + 6);
    env.hit(13, 81, t + 5, 1);
    env.hit(12, 81, t + 6, 1);
    late.push_back(trig(t + 6 + latency));

    // read the rest
    d = t + 6 + latency + 20;
    d = request(probe, d);
    for (int k = 1; k < tags.size(); k++) d = request(tags[k], d);
    for (int k = 0; k < late.size() - 2; k++) d = request(late[k], d);
    d = request(late[$], d);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Request mode: a burst of requests that fills the request queue
// -----------------------------------------------------------------------------
// 63 Tagged events of about ten hits each are requested one per frame, faster
// than one lane reads them, so the queue fills up to several dozen tags. A
// request for a Pending slot goes ahead of an older Tagged one requested
// later. The trailer target does not apply to a queue this deep.
class lroc_test_request_burst extends lroc_readout_test;
  function new();
    super.new("request_burst");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int s;
    int t;
    int from;
    int order[$];
    latency = 40;
    start_rng();
    env.sb.check_trailer = 1'b0;
    h = env.setup(latency);
    d = env.write(`LROC_REG_MODE, 1, h);
    d = env.write(`LROC_REG_TIMEOUT, 0, d);
    s = frame_start(env.max2(d + 4, h + latency));
    for (int k = 0; k < 62; k++) begin
      t = s + k;
      for (int j = 0; j < 5; j++)
        env.sensor.cluster(rng.below(8 * n_col() - 1), rng.below(191), t - latency,
                           rng.range(1, 8), 2);
      order.push_back(trig(t));
    end

    // a Pending slot requested ahead of the older Tagged slot 0
    t = frame_start(t + 40);
    env.sensor.cluster(4, 4, t - latency + 0, 3, 4);
    void'(request(trig(t), t + 4));
    void'(request(order[0], t + 4));
    order.delete(0);

    // the rest back to back in random order, one of them twice, and tag 63,
    // which is Free
    shuffle(order);
    from = t + 8;
    foreach (order[k]) begin
      from = request(order[k], from - LROC_CMD_EFFECT + 1);
      if (k == 10) from = request(order[3], from - LROC_CMD_EFFECT + 1);
    end
    void'(request(63, from - LROC_CMD_EFFECT + 1));
  endfunction
endclass

// -----------------------------------------------------------------------------
// 63 and 64 slots in flight, a trigger past busy, and tag wrap
// -----------------------------------------------------------------------------
class lroc_test_busy_full extends lroc_readout_test;
  int lost_frame = -1;

  function new();
    super.new("busy_full");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int s;
    int t;
    int from;
    int order[$];
    latency = 20;
    start_rng();
    h = env.setup(latency);
    d = env.write(`LROC_REG_MODE, 1, h);
    d = env.write(`LROC_REG_TIMEOUT, 0, d);
    s = frame_start(env.max2(d + 4, h + latency));

    // 56 triggers back to back, then one every eight crossings up to 63 in
    // flight, where busy rises
    for (int k = 0; k < 63; k++) begin
      t = (k < 56) ? s + k : s + 60 + 8 * (k - 56);
      env.hit(k % (8 * n_col()), 2 * (k / (8 * n_col())) + 100, t - latency, 1 + k % 6);
      order.push_back(trig(t));
    end

    // the one more trigger allowed, with a four-crossing window, and a
    // trigger past busy inside that window: tag 0 is still held, so it is
    // lost, and it still ends that window
    void'(env.write(`LROC_REG_WINDOW, 3, t + 4));
    t          = t + 24;
    lost_frame = frame_start(t);
    hit_span(t - latency, t - latency + 3, 150);
    order.push_back(trig(t));
    void'(trig(t + 2));
    void'(env.write(`LROC_REG_WINDOW, 0, t + 8));

    // read everything in random order
    shuffle(order);
    from = t + 20;
    foreach (order[k])
      from = request(order[k], short_run ? from - LROC_CMD_EFFECT + 1 : from + rng.range(6, 14));

    // the next trigger takes tag 1 and carries the lost-trigger flag
    t = frame_start(from + (short_run ? 40 : 150));
    env.hit(5, 5, t - latency, 3);
    from = request(trig(t), t + 8);
    if (short_run) return;

    // automatic mode, tags wrap past 63 again
    d = env.write(`LROC_REG_MODE, 0, from + 40);
    t = frame_start(d + 4);
    for (int k = 0; k < 70; k++) begin
      env.hit((3 * k) % (8 * n_col()), (7 * k) % 192, t - latency, 2);
      void'(trig(t));
      t += 8;
    end
  endfunction

  virtual function void on_crossing(int n);
    if (n == lost_frame - 1) env.ctrl.honour_busy = 1'b0;
    if (n == lost_frame) env.ctrl.honour_busy = 1'b1;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Busy in automatic mode: events drained slower than they are triggered
// -----------------------------------------------------------------------------
// Triggers come every eight crossings with twelve single-pixel hits in one
// core column in a four-crossing window. The column grants one entry per
// crossing, so the drains fall behind, events queue up until busy rises and
// the controller holds triggers back. One lane sends faster than one column
// drains, so the end-of-column FIFOs do not fill. Tags are reused only after
// their event has been received.
class lroc_test_busy_auto extends lroc_readout_test;
  int first_trigger = -1;

  function new();
    super.new("busy_auto");
    budget = 6000;
  endfunction

  virtual function void build();
    int h;
    int t;
    latency = 40;
    start_rng();
    env.sb.check_trailer = 1'b0;
    h = env.setup(latency, 4);
    t = frame_start(h + latency + 4);
    first_trigger = t;
    for (int k = 0; k < 220; k++) begin
      for (int j = 0; j < 12; j++)
        env.hit(rng.below(8), rng.below(192), t - latency + rng.below(4), rng.range(1, 3));
      env.trigger(t);
      t += 8;
    end
  endfunction

  virtual function void on_crossing(int n);
    if (first_trigger >= 0 && n + 1 > first_trigger) hold_reused_tag(n + 1);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Busy by the next-tag rule: one stale slot as the tag counter wraps onto it
// -----------------------------------------------------------------------------
// The first stale slot is freed by its timeout, the second by a late request.
class lroc_test_busy_next_tag extends lroc_readout_test;
  function new();
    super.new("busy_next_tag");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    int t0;
    int stale;
    latency = 20;
    h  = env.setup(latency);
    d  = env.write(`LROC_REG_MODE, 1, h);
    d  = env.write(`LROC_REG_TIMEOUT, 600, d);
    t0 = frame_start(env.max2(d + 4, h + latency));

    // tag 0 stale, tags 1 to 63 read at once; busy rises after tag 62 and
    // falls when the timeout of tag 0 has freed its slot
    t = t0;
    env.hit(1, 1, t - latency, 2);
    void'(trig(t));
    for (int k = 1; k < 64; k++) begin
      t += 8;
      env.hit(k % (8 * n_col()), 40 + k / 8, t - latency, 2);
      void'(request(trig(t), t + 4));
    end
    env.note(t0 + 7 + 600 + 10);

    // second round, with TIMEOUT raised for the slots tagged from now on;
    // tag 5 is stale until the counter is back at 4
    d = env.write(`LROC_REG_TIMEOUT, 3000, t0 + 620);
    t = frame_start(d + 4);
    for (int k = 0; k < 69; k++) begin
      int tag;
      env.hit((5 * k) % (8 * n_col()), 120 + k / 8, t - latency, 2);
      tag = trig(t);
      if (k == 5) stale = tag;
      else void'(request(tag, t + 4));
      t += 8;
    end

    // free the stale slot, then a few more triggers
    void'(request(stale, t + 60));
    t = frame_start(t + 160);
    for (int k = 0; k < 8; k++) begin
      env.hit((3 * k) % (8 * n_col()), 180, t - latency, 2);
      void'(request(trig(t), t + 4));
      t += 8;
    end

  endfunction
endclass

// -----------------------------------------------------------------------------
// Timeout of unrequested tags and requests around it
// -----------------------------------------------------------------------------
// With a one-crossing window, the slot of trigger t is Tagged in t + 7 and
// times out in f = t + 7 + TIMEOUT. A request in f or earlier wins, and one
// after f is refused.
class lroc_test_timeout extends lroc_readout_test;
  localparam int TIMEOUT = 60;

  function new();
    super.new("timeout");
    budget = 4000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    int base;
    latency = 20;
    h    = env.setup(latency);
    d    = env.write(`LROC_REG_MODE, 1, h);
    d    = env.write(`LROC_REG_TIMEOUT, TIMEOUT, d);
    base = env.max2(d + 4, h + latency);

    // one never requested, then requests in f - 2 to f + 4
    t = frame_start(base);
    env.hit(2, 2, t - latency, 3);
    void'(trig(t));
    env.note(t + 7 + TIMEOUT + 10);
    base = t + 100;
    for (int k = -2; k <= 4; k++) begin
      int offset;
      offset = 7 + TIMEOUT + k;
      t      = aligned(base, offset);
      env.hit(4 + k, 20 + 2 * k, t - latency, 2);
      request_at(trig(t), t + offset);
      env.note(t + offset + 10);
      base = t + 110;
    end

    // six hits of one region in six unrequested events: each timeout frees
    // one entry, so a hit after the first drop is stored and one before is lost
    t = frame_start(base);
    for (int k = 0; k < 6; k++) begin
      env.hit(6 + k % 2, 60 + (k / 2) % 2, t + 2 * k - latency, 1);
      void'(trig(t + 2 * k));
    end
    // first drop written in t + 7 + TIMEOUT: a hit of that crossing is stored
    env.hit(7, 61, t + 7 + TIMEOUT - 1, 1);
    env.hit(6, 61, t + 7 + TIMEOUT, 1);
    void'(request(trig(t + 7 + TIMEOUT + latency), t + 7 + TIMEOUT + latency + 4));

    // three Tagged slots timed out at once by a TIMEOUT write
    t = frame_start(t + 7 + TIMEOUT + latency + 60);
    d = env.write(`LROC_REG_TIMEOUT, 4000, t - 40);
    for (int k = 0; k < 3; k++) begin
      env.hit(10, 100 + 2 * k, t + k - latency, 1);
      void'(trig(t + k));
    end
    d = env.write(`LROC_REG_TIMEOUT, 40, t + 60);
    env.note(d + 20);

    // a slot Tagged while TIMEOUT is 0 never times out
    t = frame_start(d + 60);
    d = env.write(`LROC_REG_TIMEOUT, 0, t - 30);
    env.hit(11, 130, t - latency, 1);
    begin
      int tag;
      tag = trig(t);
      d   = env.write(`LROC_REG_TIMEOUT, 30, t + 20);
      void'(request(tag, d + 100));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// TIMEOUT written while Tagged slots are past the new limit
// -----------------------------------------------------------------------------
// Slots 0 and 1 are stale while tags 2 to 63 are read, so busy stays high from
// the release of tag 62. A TIMEOUT write taking effect in D times them out in
// D + 1 and D + 2, one per crossing, so the slots are Free in D + 3 and D + 4
// and busy falls in D + 5.
class lroc_test_timeout_write extends lroc_readout_test;
  function new();
    super.new("timeout_write");
    budget = 2500;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    latency = 20;
    h = env.setup(latency);
    d = env.write(`LROC_REG_MODE, 1, h);
    d = env.write(`LROC_REG_TIMEOUT, 3000, d);
    t = frame_start(env.max2(d + 4, h + latency));
    for (int k = 0; k < 64; k++) begin
      int tag;
      env.hit((7 * k) % (8 * n_col()), 2 * (k % 8) + 1, t - latency, 2);
      tag = trig(t);
      if (tag > 1) void'(request(tag, t + 4));
      t += 8;
    end
    d = env.write(`LROC_REG_TIMEOUT, 40, t + 40);

    // the tags are free again
    t = frame_start(d + 20);
    for (int k = 0; k < 4; k++) begin
      env.hit((5 * k) % (8 * n_col()), 185, t - latency, 2);
      void'(request(trig(t), t + 4));
      t += 8;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Timeouts held by TIMEOUT = 0 for longer than 2^16 crossings
// -----------------------------------------------------------------------------
// Tags 0 to 3 are Tagged under TIMEOUT = 3000, then a write of 0 holds them
// past 2^16 crossings. A write of HOLD_END, larger than the wait modulo 2^16,
// takes effect in D, so the four are due in D + 1 and time out in D + 1 to
// D + 4 in Tagged order. The request for tag 3 in D + 4 meets its timeout and
// wins. The request for tag 0 in D + 12 finds the slot Free and is refused.
class lroc_test_timeout_hold extends lroc_readout_test;
  localparam int HOLD_END = 5231;
  localparam int WRAP     = 65536;
  int hold_end_at = -1;

  function new();
    super.new("timeout_hold");
    budget = 80000;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    int tags[4];
    int tagged_first;
    int wait_first;
    latency = 12;
    h = env.setup(latency);
    d = env.write(`LROC_REG_MODE, 1, h);
    d = env.write(`LROC_REG_TIMEOUT, 3000, d);
    t = frame_start(env.max2(d + 4, h + latency));

    // four unrequested events, tag 0 with three region hits
    tagged_first = t + 7;
    env.hit(1, 10, t - latency, 2);
    env.hit(9, 40, t - latency, 2);
    env.hit(14, 100, t - latency, 2);
    tags[0] = trig(t);
    for (int k = 1; k < 4; k++) begin
      t = frame_start(t + 16);
      env.hit(3 + 2 * k, 60 + 20 * k, t - latency, 2);
      tags[k] = trig(t);
    end

    // hold, then a write that makes every slot due at once
    d = env.write(`LROC_REG_TIMEOUT, 0, t + 20);
    hold_end_at = env.write(`LROC_REG_TIMEOUT, HOLD_END, tagged_first + WRAP + 300);
    wait_first  = hold_end_at + 1 - tagged_first;
    if (wait_first <= WRAP || wait_first % WRAP >= HOLD_END || wait_first <= HOLD_END)
      lroc_report::error($sformatf("test: wait of tag 0 is %0d crossings at the TIMEOUT write",
                                   wait_first));

    request_at(tags[3], hold_end_at + 4);
    request_at(tags[0], hold_end_at + 12);
    void'(env.read(`LROC_REG_CNT_TIMEOUT, hold_end_at + 14));
    void'(env.read(`LROC_REG_CNT_REQERR, hold_end_at + 30));
    budget = hold_end_at + 2000;
  endfunction

  // The model's counts are checked against the rule as well.
  virtual function void on_crossing(int n);
    int timeouts;
    int refused;
    if (hold_end_at < 0 || n != hold_end_at + 20) return;
    timeouts = env.model.cnt[`LROC_REG_CNT_TIMEOUT].total();
    refused  = env.model.cnt[`LROC_REG_CNT_REQERR].total();
    if (timeouts != 3 || refused != 1)
      lroc_report::error($sformatf("test: model counts %0d timeouts and %0d refused requests",
                                   timeouts, refused));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Slot reuse right after a timeout
// -----------------------------------------------------------------------------
// Tags 0 and 1 are stale, triggered two crossings apart, and time out in f and
// f + 2, so their slots are Free in f + 2 and f + 4. After the wrap a frame
// past busy releases tag 0 in f + 3, which is accepted, and tag 1 in f + 4,
// which is lost.
class lroc_test_slot_reuse extends lroc_readout_test;
  localparam int TIMEOUT = 599;
  int reuse_frame = -1;

  function new();
    super.new("slot_reuse");
    budget = 2500;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    int t0;
    int f;
    latency = 20;
    h  = env.setup(latency);
    d  = env.write(`LROC_REG_MODE, 1, h);
    d  = env.write(`LROC_REG_TIMEOUT, TIMEOUT, d);
    t0 = frame_start(env.max2(d + 4, h + latency));
    f  = t0 + 7 + TIMEOUT;

    env.hit(1, 1, t0 - latency, 2);
    env.hit(3, 3, t0 + 2 - latency, 2);
    void'(trig(t0));
    void'(trig(t0 + 2));
    t = t0 + 8;
    for (int k = 2; k < 64; k++) begin
      env.hit((7 * k) % (8 * n_col()), 2 * (k % 8) + 21, t - latency, 2);
      void'(request(trig(t), t + 4));
      t += 8;
    end

    // released in f + 3 and f + 4
    reuse_frame = f + 3 - LROC_RELEASE_DELAY;
    if (frame_start(reuse_frame) != reuse_frame)
      lroc_report::error("test: the reuse frame does not start a frame");
    env.hit(5, 60, reuse_frame - latency, 2);
    env.hit(7, 62, reuse_frame + 1 - latency, 2);
    void'(request(trig(reuse_frame), reuse_frame + 12));
    void'(request(trig(reuse_frame + 1), reuse_frame + 16));

    // the next accepted trigger carries the lost-trigger flag
    t = frame_start(reuse_frame + 60);
    env.hit(9, 90, t - latency, 2);
    void'(request(trig(t), t + 4));
  endfunction

  virtual function void on_crossing(int n);
    if (n == reuse_frame - 1) env.ctrl.honour_busy = 1'b0;
    if (n == reuse_frame) env.ctrl.honour_busy = 1'b1;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Trigger in the crossing an entry expires, five entries of the region tagged
// -----------------------------------------------------------------------------
class lroc_test_expiry_trigger extends lroc_readout_test;
  function new();
    super.new("expiry_trigger");
    budget = 2500;
  endfunction

  // Six hits in one region, five triggered on their own; the sixth hit's
  // trigger is placed at a given distance from its expiry.
  function int region_case(int h0, int col, int row, int miss, ref int tags[$]);
    for (int k = 0; k < 6; k++) begin
      env.hit(col + k % 2, row + (k / 2) % 2, h0 + 2 * k, 1 + k);
      if (k < 5) tags.push_back(trig(h0 + 2 * k + latency));
    end
    // the seventh hit of the region is lost, the sixth expires in
    // h0 + 10 + L + 6, where a trigger for h0 + 10 + L is evaluated
    env.hit(col, row + 1, h0 + 12, 2);
    tags.push_back(trig(h0 + 10 + latency + miss));
    return h0 + 10 + latency + miss;
  endfunction

  virtual function void build();
    int h;
    int d;
    int last;
    int tags[$];
    latency = 40;
    start_rng();
    h = env.setup(latency);
    d = env.write(`LROC_REG_MODE, 1, h);
    d = env.write(`LROC_REG_TIMEOUT, 0, d);
    h = env.max2(d + 2, h);

    // trigger in the expiry crossing; one crossing late and one early, where
    // the sixth entry is freed and its event is empty
    last = region_case(h + 2, 2, 20, 0, tags);
    if (!short_run) begin
      last = region_case(h + 42, 8 * n_col() - 2, 150, 1, tags);
      last = region_case(h + 82, 10, 90, -1, tags);
    end

    // a hit of the crossing the tagged entry would have expired in is lost
    env.hit(3, 21, h + 2 + 10 + latency + 5, 1);

    // read all in random order
    shuffle(tags);
    d = last + 20;
    foreach (tags[k]) d = request(tags[k], d + 6);

    // region free again
    env.hit(2, 20, d + 40, 2);
    void'(request(trig(d + 40 + latency), d + 40 + latency + 4));
  endfunction
endclass

// -----------------------------------------------------------------------------
// ToT still counting when the entry expires
// -----------------------------------------------------------------------------
// An entry of crossing h expires in h + L + 6, so a pixel high for L + 4
// crossings or more reports 15, and one high for L + 3 reports L + 3.
class lroc_test_tot_expiry extends lroc_readout_test;
  function new();
    super.new("tot_expiry");
    budget = 2500;
  endfunction

  virtual function void build();
    int h;
    int d;
    int t;
    latency = 6;
    h = env.setup(latency, 4);

    // automatic mode: each offset of a four-crossing window, lengths around L + 4
    t = frame_start(h + latency + 4);
    for (int k = 0; k < 4; k++) begin
      env.hit(2 * k, 10, t - latency + k, latency + 3);
      env.hit(2 * k + 1, 10, t - latency + k, latency + 4);
      env.hit(2 * k, 12, t - latency + k, latency + 9);
    end
    // pile-up: a second pulse on a pixel still high lengthens the first
    env.hit(9, 14, t - latency, 4);
    env.hit(9, 14, t - latency + 2, 8);
    void'(trig(t));

    // request mode: read long after the expiry
    d = env.write(`LROC_REG_MODE, 1, t + 30);
    t = frame_start(d + latency + 4);
    for (int k = 0; k < 4; k++) begin
      env.hit(2 * k + 8, 30, t - latency + k, latency + 3 + k % 2);
      env.hit(2 * k + 9, 31, t - latency + k, 30);
    end
    void'(request(trig(t), t + 60));
    if (short_run) return;

    // latency 0: every pulse of four crossings or more reports 15
    t = env.setup(0, 4, t + 100);
    latency = 0;
    t = frame_start(t + 4);
    for (int k = 0; k < 4; k++) begin
      env.hit(2 * k, 50, t + k, 3);
      env.hit(2 * k + 1, 51, t + k, 4);
    end
    void'(request(trig(t), t + 30));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Random traffic in phases of random window and mode
// -----------------------------------------------------------------------------
// Triggers are Poisson at 1 MHz, at design or three times design occupancy.
// In request mode most events are requested after a random delay, some twice,
// and the rest time out. A last, dense phase in request mode keeps triggers
// seven crossings apart or more and requests late, so busy_o rises.
class lroc_test_readout_random extends lroc_readout_test;
  int triggers    = 80;
  int phases      = 4;
  int seen        = 0;
  int dense_from  = -1;
  int early       = 0;
  bit early_done[int];
  int want_at[$];
  int want_tag[$];

  localparam int TIMEOUT       = 600;
  localparam int DENSE_TIMEOUT = 2000;

  function new();
    super.new("readout_random");
    budget = 40000;
  endfunction

  virtual function void build();
    int h;
    int t;
    int d;
    int from;
    int last_hit;
    int first_mode;
    latency = 100;
    start_rng();
    void'($value$plusargs("TRIGGERS=%d", triggers));
    void'($value$plusargs("PHASES=%d", phases));
    void'($value$plusargs("EARLY=%d", early));
    h          = env.setup(latency);
    foreign_traffic();
    d          = env.write(`LROC_REG_TIMEOUT, TIMEOUT, h);
    from       = d + 10;
    first_mode = rng.below(2);
    for (int p = 0; p < phases; p++) begin
      int  window;
      real rate;
      window   = rng.range(1, 4);
      rate     = rng.chance(1, 2) ? 3.0e-4 : 1.0e-4;
      d        = env.write(`LROC_REG_WINDOW, window - 1, from);
      d        = env.write(`LROC_REG_MODE, (p + first_mode) % 2, d);
      h        = d + 10;
      last_hit = h + 40 * triggers;
      traffic(h, last_hit, rate);
      t = h + latency;
      for (int k = 0; k < triggers; k++) begin
        t += rng.exp_gap(40.0);
        if (t > last_hit + latency) break;
        void'(trig(t));
      end
      // the next phase starts once every event has been read or timed out
      from = t + TIMEOUT + 100;
      env.note(from);
    end

    // dense phase
    d          = env.write(`LROC_REG_WINDOW, rng.range(0, 3), from);
    d          = env.write(`LROC_REG_MODE, 1, d);
    d          = env.write(`LROC_REG_TIMEOUT, DENSE_TIMEOUT, d);
    h          = d + 10;
    last_hit   = h + 12 * 2 * triggers;
    dense_from = h + latency;
    traffic(h, last_hit, 1.0e-4);
    t = h + latency;
    for (int k = 0; k < 2 * triggers; k++) begin
      t += env.max2(7, rng.exp_gap(11.0));
      if (t > last_hit + latency) break;
      void'(trig(t));
    end
    from = t + 1600;
    env.note(from);
    budget = from + 2000;
  endfunction

  // clustered hits and noisy pixels, and four pixels firing every few
  // crossings so that pulses pile up
  function void traffic(int from, int to, real rate);
    env.sensor.background(from, to, rate, 2.0e-6);
    for (int p = 0; p < 4; p++) begin
      int pixel;
      pixel = rng.below(8 * n_col() * 192);
      for (int h = from + rng.below(10); h < to; h += rng.range(3, 40))
        env.sensor.hit_pixel(pixel, h, rng.range(1, 12));
    end
  endfunction

  // Requests follow the released triggers, with their actual tags. With
  // +EARLY=p, p percent are sent in the first frame after the trigger frame,
  // so many find the window still open. In the dense phase a tag is reused
  // only once the event that last held it has been received.
  virtual function void on_crossing(int n);
    if (dense_from >= 0 && n + 1 >= dense_from - 8) hold_reused_tag(n + 1);
    if (early > 0 && env.model.request_mode()) begin
      for (int t = n; t < n + 4; t++) begin
        if (!env.model.announced.exists(t) || env.model.announced[t].frame_first != n) continue;
        if (rng.below(100) >= early) continue;
        early_done[t] = 1'b1;
        want_at.push_back(n + 1);
        want_tag.push_back(env.model.announced[t].frame_tag);
      end
    end
    while (seen < env.model.all_triggers.size()) begin
      lroc_trigger trig;
      bit          dense;
      trig  = env.model.all_triggers[seen++];
      dense = dense_from >= 0 && trig.t >= dense_from;
      if (!trig.accepted || !env.model.request_mode() || early_done.exists(trig.t)) continue;
      if (!dense && rng.chance(1, 10)) begin
        env.note(trig.t + 10 + TIMEOUT + 10);
        continue;
      end
      want_at.push_back(n + (dense ? rng.range(2, 1400) : rng.range(2, 400)));
      want_tag.push_back(trig.tag);
      if (rng.chance(1, 8)) begin
        want_at.push_back(want_at[$] + rng.range(1, 6));
        want_tag.push_back(trig.tag);
      end
    end
    for (int k = 0; k < want_at.size(); k++) begin
      if (want_at[k] <= n + 1) begin
        void'(request(want_tag[k], n + 1));
        want_at.delete(k);
        want_tag.delete(k);
        k--;
      end
    end
    if (want_at.size() > 0) env.note(n + 2);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Registry
// -----------------------------------------------------------------------------
class lroc_tests_readout;
  static function lroc_test create(string name);
    case (name)
      "windows":         begin lroc_test_windows t = new; return t; end
      "request_order":   begin lroc_test_request_order t = new; return t; end
      "request_pending": begin lroc_test_request_pending t = new; return t; end
      "request_burst":   begin lroc_test_request_burst t = new; return t; end
      "request_drain":   begin lroc_test_request_drain t = new; return t; end
      "busy_full":       begin lroc_test_busy_full t = new; return t; end
      "busy_next_tag":   begin lroc_test_busy_next_tag t = new; return t; end
      "busy_auto":       begin lroc_test_busy_auto t = new; return t; end
      "timeout":         begin lroc_test_timeout t = new; return t; end
      "timeout_write":   begin lroc_test_timeout_write t = new; return t; end
      "timeout_hold":    begin lroc_test_timeout_hold t = new; return t; end
      "slot_reuse":      begin lroc_test_slot_reuse t = new; return t; end
      "expiry_trigger":  begin lroc_test_expiry_trigger t = new; return t; end
      "tot_expiry":      begin lroc_test_tot_expiry t = new; return t; end
      "readout_random":  begin lroc_test_readout_random t = new; return t; end
      default: return null;
    endcase
  endfunction
endclass
