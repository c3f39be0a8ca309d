// =============================================================================
// lroc_tb_cmd.svh : command frames, controller and frame monitor
// =============================================================================

// -----------------------------------------------------------------------------
// Frame code
// -----------------------------------------------------------------------------
class lroc_frame;
  static function bit [15:0] make(bit [3:0] code, bit [9:0] payload);
    bit [15:0] frame;
    frame    = {code, payload, 2'b00};
    frame[1] = ~(^frame[15:8]);
    frame[0] = ~(^frame[7:2]);
    return frame;
  endfunction

  static function bit parity_ok(bit [15:0] frame);
    return (^{frame[15:8], frame[1]}) && (^{frame[7:2], frame[0]});
  endfunction

  static function bit code_known(bit [3:0] code);
    case (code)
      4'h1, 4'h2, 4'h3, 4'h4, 4'h5, 4'h6, 4'h7, 4'h9, 4'hA, 4'hF: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  static function bit [15:0] trigger(bit [3:0] pattern, int tag);
    return make(`LROC_CODE_TRIGGER, {pattern, 6'(tag)});
  endfunction

  static function bit [15:0] data(bit [7:0] value, int index);
    return make(`LROC_CODE_DATA, {value, 2'(index)});
  endfunction

  static function string name(bit [3:0] code);
    case (code)
      4'h1: return "trigger";
      4'h2: return "read_request";
      4'h3: return "clear";
      4'h4: return "bcr";
      4'h5: return "ecr";
      4'h6: return "reg_write";
      4'h7: return "reg_read";
      4'h9: return "injection";
      4'hA: return "data";
      4'hF: return "sync";
      default: return "unknown";
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Planned frame slot
// -----------------------------------------------------------------------------
class lroc_slot;
  int        index;
  bit [ 3:0] code;
  bit [ 9:0] payload;
  bit [ 3:0] pattern;
  int        tag_force  = -1;
  bit        raw        = 1'b0;
  bit [15:0] raw_frame;
  int        write_part = -1;
  int        reg_addr   = -1;
  int        reg_data   = 0;
  bit [15:0] corrupt    = 0;
endclass

// One trigger as sent by the controller
class lroc_sent_trigger;
  int t;
  int tag_sent;
  int tag_expected;
  int evcnt;
  int frame_first;
  int frame_last;
  int index_in_frame;
endclass

// One frame as sent, handed to the reference model
class lroc_sent_frame;
  int               first;
  int               last;
  bit        [15:0] frame;
  bit        [ 3:0] code;
  lroc_slot         plan;
  lroc_sent_trigger triggers[$];
  int               write_addr = -1;
  int               write_data = 0;
endclass

// -----------------------------------------------------------------------------
// Controller
// -----------------------------------------------------------------------------
class lroc_controller;
  int             bit_offset   = 0;
  lroc_slot       plan[int];
  int             slips[int];

  // own counts
  int             tag          = 0;
  longint         evcnt        = 0;
  int             orbit        = 3564;
  int             bcr_crossing = -1;
  int             sent_triggers = 0;
  int             withheld     = 0;

  // busy handling
  bit             busy_seen    = 1'b0;
  int             after_rise   = 0;
  bit             honour_busy  = 1'b1;

  // register write waiting for its data frames
  lroc_sent_frame open_write;
  lroc_sent_frame finished[$];

  // automatic injection triggers the controller counts (section 5.11)
  int               inj_expected[$];
  lroc_sent_trigger inj_sent[$];

  function void reset_counts();
    inj_expected.delete();
    tag          = 0;
    evcnt        = 0;
    bcr_crossing = -1;
    orbit        = 3564;
    busy_seen    = 1'b0;
    after_rise   = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot geometry
  // ---------------------------------------------------------------------------
  function int slot_first(int slot);
    return (16 * slot + bit_offset) / 4;
  endfunction

  function int slot_last(int slot);
    return (16 * slot + bit_offset + 15) / 4;
  endfunction

  function int first_slot_from(int crossing);
    int slot;
    slot = (4 * crossing - bit_offset + 15) / 16;
    if (slot < 0) slot = 0;
    while (slot_first(slot) < crossing) slot++;
    while (slot > 0 && slot_first(slot - 1) >= crossing) slot--;
    return slot;
  endfunction

  function bit slot_free(int slot);
    return !plan.exists(slot);
  endfunction

  function int find_free(int from, int count);
    int slot;
    slot = first_slot_from(from);
    forever begin
      bit ok;
      ok = 1'b1;
      for (int k = 0; k < count; k++) if (!slot_free(slot + k)) ok = 1'b0;
      if (ok) return slot;
      slot++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Planning
  // ---------------------------------------------------------------------------
  // Trigger for crossing t, merged into the frame that covers it.
  function int trigger(int t, int tag_force = -1);
    int       slot;
    int       position;
    lroc_slot item;
    slot = (t - bit_offset / 4) / 4;
    if (t - bit_offset / 4 < 0 || slot_first(slot) > t || slot_first(slot) + 3 < t) begin
      lroc_report::error($sformatf("test asks for a trigger at crossing %0d that no frame covers", t));
      return -1;
    end
    position = t - slot_first(slot);
    if (plan.exists(slot)) begin
      item = plan[slot];
      if (item.code != `LROC_CODE_TRIGGER || item.raw) begin
        lroc_report::error($sformatf("trigger at crossing %0d meets a %s frame", t,
                                     lroc_frame::name(item.code)));
        return -1;
      end
      if (tag_force >= 0 && item.pattern != 0) begin
        lroc_report::error("a forced tag must start its own frame");
        return -1;
      end
    end else begin
      item       = new;
      item.index = slot;
      item.code  = `LROC_CODE_TRIGGER;
      plan[slot] = item;
    end
    item.pattern[3-position] = 1'b1;
    if (tag_force >= 0) item.tag_force = tag_force;
    return slot;
  endfunction

  // Frame of one slot at the first free slot from a crossing. Returns F.
  function int command(bit [3:0] code, bit [9:0] payload, int from);
    lroc_slot item;
    item         = new;
    item.index   = find_free(from, 1);
    item.code    = code;
    item.payload = payload;
    plan[item.index] = item;
    return slot_first(item.index);
  endfunction

  function int trigger_frame(bit [3:0] pattern, int from, int tag_force = -1);
    lroc_slot item;
    item           = new;
    item.index     = find_free(from, 1);
    item.code      = `LROC_CODE_TRIGGER;
    item.pattern   = pattern;
    item.tag_force = tag_force;
    plan[item.index] = item;
    return slot_first(item.index);
  endfunction

  function int raw_frame(bit [15:0] frame, int from);
    lroc_slot item;
    item           = new;
    item.index     = find_free(from, 1);
    item.code      = frame[15:12];
    item.raw       = 1'b1;
    item.raw_frame = frame;
    plan[item.index] = item;
    return slot_first(item.index);
  endfunction

  // Register write in three consecutive slots. Returns F of the last data frame.
  function int reg_write(int addr, int data, int from);
    int slot;
    slot = find_free(from, 3);
    for (int k = 0; k < 3; k++) begin
      lroc_slot item;
      item            = new;
      item.index      = slot + k;
      item.write_part = k;
      item.reg_addr   = addr;
      item.reg_data   = data;
      case (k)
        0:       begin item.code = `LROC_CODE_REG_WRITE; item.payload = {8'(addr), 2'b00}; end
        1:       begin item.code = `LROC_CODE_DATA; item.payload = {8'(data >> 8), 2'd0}; end
        default: begin item.code = `LROC_CODE_DATA; item.payload = {8'(data), 2'd1}; end
      endcase
      plan[slot+k] = item;
    end
    return slot_first(slot + 2);
  endfunction

  function int reg_read(int addr, int from);
    return command(`LROC_CODE_REG_READ, {8'(addr), 2'b00}, from);
  endfunction

  // ---------------------------------------------------------------------------
  // Busy (section 5.5): one more trigger after the rise, then none
  // ---------------------------------------------------------------------------
  function void see_busy(bit busy);
    if (busy && !busy_seen) after_rise = 0;
    busy_seen = busy;
  endfunction

  function int bunch(int crossing);
    if (bcr_crossing < 0) return -1;
    return mod_pos(crossing - bcr_crossing, orbit);
  endfunction

  // ---------------------------------------------------------------------------
  // Emission: the four bits of one crossing, cmd_i[3] first
  // ---------------------------------------------------------------------------
  // A slip of the clock recovery repeats bits of the line from a crossing on.
  function bit [3:0] emit(int crossing, ref lroc_sent_frame sent[$]);
    bit [3:0] bits;
    count_injections_before(crossing);
    if (slips.exists(crossing)) bit_offset += slips[crossing];
    for (int i = 0; i < 4; i++) begin
      int        b;
      int        slot;
      int        position;
      bit [15:0] frame;
      b = 4 * crossing + i;
      if (b < bit_offset) begin
        bits[3-i] = 1'b0;
        continue;
      end
      slot     = (b - bit_offset) / 16;
      position = (b - bit_offset) % 16;
      if (position == 0) finalize(slot, crossing, sent);
      frame     = plan.exists(slot) ? frame_of(plan[slot]) : `LROC_SYNC_FRAME;
      bits[3-i] = frame[15-position];
      if (position == 15 && plan.exists(slot)) plan.delete(slot);
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Automatic injection triggers
  // ---------------------------------------------------------------------------
  // The controller counts the automatic trigger for crossing t like one of its
  // own, unless a command trigger of the same crossing takes its place.
  function void expect_injection(int t);
    inj_expected.push_back(t);
    inj_expected.sort();
  endfunction

  function void count_injection(int t);
    lroc_sent_trigger trig;
    trig                = new;
    trig.t              = t;
    trig.tag_sent       = tag;
    trig.tag_expected   = tag;
    trig.evcnt          = int'(evcnt);
    trig.frame_first    = -1;
    trig.frame_last     = -1;
    trig.index_in_frame = 0;
    inj_sent.push_back(trig);
    tag = (tag + 1) % 64;
    evcnt++;
  endfunction

  // Injection triggers released before the crossing, or before the triggers
  // of a frame starting in it.
  function void count_injections_before(int crossing, bit [3:0] pattern = 0);
    while (inj_expected.size() > 0 && inj_expected[0] < crossing + 4) begin
      int t;
      int earlier;
      int later;
      t = inj_expected[0];
      if (t >= crossing) begin
        if (pattern == 0) return;
        earlier = 0;
        later   = 0;
        for (int k = 0; k < 4; k++) begin
          if (!pattern[3-k]) continue;
          if (crossing + k < t) earlier++;
          if (crossing + k > t) later++;
        end
        if (pattern[3-(t-crossing)]) begin
          void'(inj_expected.pop_front());
          continue;
        end
        if (earlier > 0 && later > 0)
          lroc_report::error($sformatf(
              "test sends a trigger frame around the injection trigger of crossing %0d", t));
        if (earlier > 0) return;
      end
      void'(inj_expected.pop_front());
      count_injection(t);
    end
  endfunction

  // corrupt flips bits on the line after the frame is made
  function bit [15:0] frame_of(lroc_slot item);
    if (item.raw) return item.raw_frame ^ item.corrupt;
    return lroc_frame::make(item.code, item.payload) ^ item.corrupt;
  endfunction

  // Decide the content of a slot when its first bit goes out.
  function void finalize(int slot, int crossing, ref lroc_sent_frame sent[$]);
    lroc_slot       item;
    lroc_sent_frame record;
    if (!plan.exists(slot)) return;
    item = plan[slot];
    if (item.code == `LROC_CODE_TRIGGER && !item.raw) begin
      int n;
      int first_tag;
      n = popcount4(item.pattern);
      if (honour_busy && busy_seen && after_rise >= 1) begin
        withheld += n;
        lroc_report::info($sformatf("controller withholds %0d trigger(s) at crossing %0d while busy",
                                    n, crossing));
        plan.delete(slot);
        return;
      end
      if (busy_seen) after_rise += n;
      count_injections_before(slot_first(slot), item.pattern);
      first_tag = (item.tag_force >= 0) ? item.tag_force : tag;
      if (item.tag_force >= 0) begin
        int d;
        d = mod_pos(item.tag_force - tag, 64);
        if (d >= 32) d -= 64;
        evcnt += d;
      end
      item.payload = {item.pattern, 6'(first_tag)};
      record       = new;
      for (int k = 0; k < 4; k++) begin
        if (item.pattern[3-k]) begin
          lroc_sent_trigger trig;
          trig                = new;
          trig.t              = slot_first(slot) + k;
          trig.tag_sent       = (first_tag + record.triggers.size()) % 64;
          trig.tag_expected   = trig.tag_sent;
          trig.evcnt          = int'(evcnt);
          trig.frame_first    = slot_first(slot);
          trig.frame_last     = slot_last(slot);
          trig.index_in_frame = record.triggers.size();
          record.triggers.push_back(trig);
          evcnt++;
          sent_triggers++;
        end
      end
      tag = (first_tag + n) % 64;
    end else begin
      record = new;
    end
    record.first = slot_first(slot);
    record.last  = slot_last(slot);
    record.plan  = item;
    record.frame = frame_of(item);
    record.code  = record.frame[15:12];
    if (!item.raw && item.code == `LROC_CODE_BCR) bcr_crossing = record.first;
    if (!item.raw && item.code == `LROC_CODE_ECR) evcnt = 0;
    if (!item.raw && item.write_part >= 0) begin
      record.write_addr = item.reg_addr;
      record.write_data = item.reg_data;
      if (item.write_part == 2 && item.reg_addr == `LROC_REG_ORBIT) orbit = item.reg_data & 12'hFFF;
    end
    sent.push_back(record);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Frame monitor
// -----------------------------------------------------------------------------
// Follows the bit stream the way section 4.2 describes the decoder, without
// reference to the controller's plan, and lists every command it would execute.
class lroc_frame_event;
  int        first;
  int        last    = -1;
  bit [15:0] frame;
  string     kind;
  int        address = -1;
  int        data    = 0;
endclass

class lroc_frame_monitor;
  bit        [15:0] shift;
  longint           bit_count   = 0;
  bit               locked      = 1'b0;
  longint           last_sync   = -100;
  int               sync_run    = 0;
  int               phase       = 0;
  int               bad_run     = 0;
  int               dropped     = 0;
  int               write_state = 0;
  int               write_addr  = 0;
  int               write_high  = 0;
  int               fresh_bits  = 0;
  lroc_frame_event  events[$];

  function void restart();
    locked      = 1'b0;
    sync_run    = 0;
    last_sync   = -100;
    bad_run     = 0;
    write_state = 0;
    shift       = 0;
    fresh_bits  = 0;
  endfunction

  // bit_count is the absolute stream position after the bit, so frames keep
  // their crossings across a reset that skips bits
  function void push(int crossing, bit [3:0] bits);
    for (int i = 3; i >= 0; i--) begin
      shift     = {shift[14:0], bits[i]};
      bit_count = 4 * longint'(crossing) + (4 - i);
      fresh_bits++;
      if (!locked) begin
        if (shift == `LROC_SYNC_FRAME && fresh_bits >= 16) begin
          if (bit_count - last_sync == 16) sync_run++;
          else sync_run = 1;
          last_sync = bit_count;
          if (sync_run == `LROC_LOCK_SYNCS) begin
            locked  = 1'b1;
            phase   = int'(bit_count % 16);
            bad_run = 0;
          end
        end
      end else if (int'(bit_count % 16) == phase) begin
        frame_end(crossing, shift, bit_count);
      end
    end
  endfunction

  function void frame_end(int crossing, bit [15:0] frame, longint end_bit);
    bit              good;
    lroc_frame_event ev;
    int              first;
    first = int'((end_bit - 16) / 4);
    good  = lroc_frame::parity_ok(frame) && lroc_frame::code_known(frame[15:12]);
    if (good && frame[15:12] == `LROC_CODE_TRIGGER && frame[11:8] == 0) good = 1'b0;
    if (good && frame[15:12] == `LROC_CODE_SYNC && frame != `LROC_SYNC_FRAME) good = 1'b0;
    if (good && frame[15:12] == `LROC_CODE_DATA) begin
      if (write_state == 0 || frame[3:2] != 2'(write_state - 1)) good = 1'b0;
    end
    if (write_state != 0 && !(good && frame[15:12] == `LROC_CODE_DATA)) begin
      dropped++;
      write_state = 0;
      add(first, frame, "write_aborted");
    end
    if (!good) begin
      dropped++;
      bad_run++;
      add(first, frame, "bad");
      if (bad_run == `LROC_UNLOCK_BAD) begin
        dropped++;
        restart();
        add(first, frame, "unlock");
      end
      return;
    end
    bad_run = 0;
    case (frame[15:12])
      `LROC_CODE_SYNC: ;
      `LROC_CODE_REG_WRITE: begin
        write_state = 1;
        write_addr  = frame[11:4];
      end
      `LROC_CODE_DATA: begin
        if (write_state == 2) begin
          write_state = 0;
          add(first, frame, "write_done");
          events[$].address = write_addr;
          events[$].data    = {write_high[7:0], frame[11:4]};
        end else begin
          write_state = 2;
          write_high  = frame[11:4];
        end
      end
      default: begin
        add(first, frame, lroc_frame::name(frame[15:12]));
        events[$].last = int'((end_bit - 1) / 4);
      end
    endcase
  endfunction

  function void add(int first, bit [15:0] frame, string kind);
    lroc_frame_event ev;
    ev       = new;
    ev.first = first;
    ev.frame = frame;
    ev.kind  = kind;
    events.push_back(ev);
  endfunction
endclass
