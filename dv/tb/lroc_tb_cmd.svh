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

  // first frame of a register access, read request and clear
  static function bit [15:0] addressed(bit [3:0] code, int chip, int tag = 0);
    return make(code, {4'(chip), 6'(tag)});
  endfunction

  // Line registers are written only by writes addressed to every chip
  static function bit line_register(int address);
    return address == `LROC_REG_LATENCY || address == `LROC_REG_INJ_CTRL ||
        address == `LROC_REG_INJ_DELAY || address == `LROC_REG_INJ_WIDTH;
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
  int        read_part  = -1;
  int        access     = -1;
  int        chip       = -1;
  int        reg_addr   = -1;
  int        reg_data   = 0;
  bit        foreign    = 1'b0;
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
  int               write_chip = -1;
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

  // chip addressing (section 4.5)
  int               own_id        = 0;
  lroc_rng          rng;

  // Commands addressed to other chips, put into free slots at foreign_rate
  // per thousand. None go out before quiet_until, so that they never delay
  // the four syncs of a lock. other_ids lists the IDs of further chips of
  // the line, which they avoid.
  int               foreign_rate  = 0;
  int               quiet_until   = 0;
  bit        [15:0] other_ids     = 0;
  int               foreign_sent[string];

  function new(int unsigned seed = 1);
    rng = new(seed ^ 32'h5EED_C7A1);
  endfunction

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
    if (plan.exists(slot) && plan[slot].foreign) displace_foreign(slot);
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

  // ---------------------------------------------------------------------------
  // Addressed commands (sections 4.3 and 4.5)
  // ---------------------------------------------------------------------------
  // The default target is the own ID or 15 at random, and 15 for a line
  // register.
  function int target(int chip, int address = -1);
    if (chip >= 0) return chip & 15;
    if (address >= 0 && lroc_frame::line_register(address)) return `LROC_CHIP_ID_ALL;
    return rng.chance(1, 2) ? own_id : `LROC_CHIP_ID_ALL;
  endfunction

  // whether this chip executes a command addressed to chip
  function bit executes(int chip, int address = -1);
    if (chip != own_id && chip != `LROC_CHIP_ID_ALL) return 1'b0;
    return address < 0 || !lroc_frame::line_register(address) || chip == `LROC_CHIP_ID_ALL;
  endfunction

  // ID frame and data frames of an access from a slot on
  function void plan_access(int slot, bit [3:0] code, int address, int data, int chip,
                            bit foreign = 1'b0);
    int parts;
    parts = (code == `LROC_CODE_REG_WRITE) ? 4 : 2;
    for (int k = 0; k < parts; k++) begin
      lroc_slot item;
      item          = new;
      item.index    = slot + k;
      item.access   = slot;
      item.chip     = chip;
      item.reg_addr = address;
      item.reg_data = data;
      item.foreign  = foreign;
      if (code == `LROC_CODE_REG_WRITE) item.write_part = k;
      else item.read_part = k;
      item.code = (k == 0) ? code : `LROC_CODE_DATA;
      case (k)
        0:       item.payload = {4'(chip), 6'd0};
        1:       item.payload = {8'(address), `LROC_INDEX_ADDR};
        2:       item.payload = {8'(data >> 8), `LROC_INDEX_HIGH};
        default: item.payload = {8'(data), `LROC_INDEX_LOW};
      endcase
      plan[slot+k] = item;
    end
  endfunction

  // Register write in four consecutive slots. Returns F of the last data frame.
  function int reg_write(int addr, int data, int from, int chip = -1);
    int slot;
    chip = target(chip, addr);
    slot = find_free(from, 4);
    plan_access(slot, `LROC_CODE_REG_WRITE, addr, data, chip);
    return slot_first(slot + 3);
  endfunction

  // Register read in two consecutive slots. Returns F of the address frame.
  function int reg_read(int addr, int from, int chip = -1);
    int slot;
    chip = target(chip);
    slot = find_free(from, 2);
    plan_access(slot, `LROC_CODE_REG_READ, addr, 0, chip);
    return slot_first(slot + 1);
  endfunction

  function int read_request(int tag, int from, int chip = -1);
    return command(`LROC_CODE_READ_REQ, {4'(target(chip)), 6'(tag)}, from);
  endfunction

  function int clear(int from, int chip = -1);
    return command(`LROC_CODE_CLEAR, {4'(target(chip)), 6'd0}, from);
  endfunction

  // A planned frame that a trigger needs displaces a foreign access. When
  // the access has begun, its ID frame is already out and the trigger
  // aborts it (section 4.4), which the model counts.
  function void displace_foreign(int slot);
    int first;
    first = plan[slot].access;
    if (!plan.exists(first))
      lroc_report::info($sformatf("trigger frame at crossing %0d aborts a foreign access",
                                  slot_first(slot)));
    for (int k = first; k < first + 4; k++)
      if (plan.exists(k) && plan[k].foreign && plan[k].access == first) plan.delete(k);
  endfunction

  // ---------------------------------------------------------------------------
  // Foreign commands
  // ---------------------------------------------------------------------------
  // An ID other than the own one, 15 and those of other_ids, or -1
  function int foreign_id();
    int ids[$];
    for (int id = 0; id < 15; id++) if (id != own_id && !other_ids[id]) ids.push_back(id);
    if (ids.size() == 0) return -1;
    return ids[rng.below(ids.size())];
  endfunction

  // Read requests, clears, reads and writes addressed to another chip, and
  // line-register writes addressed to one chip, the own one included. No
  // chip of the line executes any of them.
  function void maybe_foreign(int slot);
    int kind;
    int chip;
    int address;
    int registers[$];
    if (foreign_rate <= 0 || slot_first(slot) < quiet_until) return;
    if (!rng.chance(foreign_rate, 1000)) return;
    chip = foreign_id();
    if (chip < 0) return;
    kind = rng.below(5);
    case (kind)
      0: begin
        plan_single(slot, `LROC_CODE_READ_REQ, {4'(chip), 6'(rng.below(64))});
        count_foreign("read_request");
      end
      1: begin
        plan_single(slot, `LROC_CODE_CLEAR, {4'(chip), 6'd0});
        count_foreign("clear");
      end
      2: begin
        if (!slot_free(slot + 1)) return;
        address = rng.chance(1, 4) ? rng.range(8'h40, 8'h5F) : rng.range(8'h00, 8'h3C);
        plan_access(slot, `LROC_CODE_REG_READ, address, 0, chip, 1'b1);
        count_foreign("reg_read");
      end
      3: begin
        for (int k = 1; k < 4; k++) if (!slot_free(slot + k)) return;
        registers = '{`LROC_REG_WINDOW, `LROC_REG_MODE, `LROC_REG_TIMEOUT, `LROC_REG_HIT_CAP,
                      `LROC_REG_PACK_HOLD, `LROC_REG_LANES, `LROC_REG_COLMASK_LO,
                      `LROC_REG_COLMASK_HI, `LROC_REG_ORBIT, `LROC_REG_MON_INTERVAL,
                      `LROC_REG_DSY_INTERVAL, `LROC_REG_PIX_ADDR, `LROC_REG_PIX_DATA,
                      `LROC_REG_PIX_CMD, `LROC_REG_LUMI_CTRL, `LROC_REG_CNT_CLEAR,
                      `LROC_REG_LATENCY, `LROC_REG_INJ_CTRL, `LROC_REG_MERGE};
        address = registers[rng.below(registers.size())];
        plan_access(slot, `LROC_CODE_REG_WRITE, address, rng.below(65536), chip, 1'b1);
        count_foreign("reg_write");
      end
      default: begin
        for (int k = 1; k < 4; k++) if (!slot_free(slot + k)) return;
        registers = '{`LROC_REG_LATENCY, `LROC_REG_INJ_CTRL, `LROC_REG_INJ_DELAY,
                      `LROC_REG_INJ_WIDTH};
        address = registers[rng.below(registers.size())];
        if (own_id != 15 && rng.chance(1, 2)) chip = own_id;
        plan_access(slot, `LROC_CODE_REG_WRITE, address, rng.below(65536), chip, 1'b1);
        count_foreign("line_write");
      end
    endcase
  endfunction

  function void plan_single(int slot, bit [3:0] code, bit [9:0] payload);
    lroc_slot item;
    item         = new;
    item.index   = slot;
    item.access  = slot;
    item.code    = code;
    item.payload = payload;
    item.chip    = payload[9:6];
    item.foreign = 1'b1;
    plan[slot]   = item;
  endfunction

  function void count_foreign(string kind);
    foreign_sent[kind] = foreign_sent.exists(kind) ? foreign_sent[kind] + 1 : 1;
  endfunction

  function int foreign_total();
    int total;
    total = 0;
    foreach (foreign_sent[kind]) total += foreign_sent[kind];
    return total;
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
    if (!plan.exists(slot)) maybe_foreign(slot);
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
      record.write_chip = item.chip;
      if (item.write_part == 3 && item.reg_addr == `LROC_REG_ORBIT && executes(item.chip))
        orbit = item.reg_data & 12'hFFF;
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
  int        chip    = -1;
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
  int               fresh_bits  = 0;
  int               search_from = 0;

  // register access in progress (sections 4.3 and 4.4): its code, the data
  // frames taken so far, and its fields
  bit        [ 3:0] access_code = 0;
  int               access_step = 0;
  int               access_chip = 0;
  int               access_addr = 0;
  int               access_high = 0;
  lroc_frame_event  events[$];

  function void restart();
    locked      = 1'b0;
    sync_run    = 0;
    last_sync   = -100;
    bad_run     = 0;
    access_code = 0;
    shift       = 0;
    fresh_bits  = 0;
    search_from = 0;
  endfunction

  // bit_count is the absolute stream position after the bit, so frames keep
  // their crossings across a reset that skips bits
  function void push(int crossing, bit [3:0] bits);
    for (int i = 3; i >= 0; i--) begin
      shift     = {shift[14:0], bits[i]};
      bit_count = 4 * longint'(crossing) + (4 - i);
      fresh_bits++;
      if (!locked) begin
        if (shift == `LROC_SYNC_FRAME && fresh_bits >= 16 &&
            int'((bit_count - 16) / 4) >= search_from) begin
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

  // Data frames of a write carry index 2, 0 and 1, that of a read index 2.
  function int expected_index();
    case (access_step)
      0:       return `LROC_INDEX_ADDR;
      1:       return `LROC_INDEX_HIGH;
      default: return `LROC_INDEX_LOW;
    endcase
  endfunction

  function void frame_end(int crossing, bit [15:0] frame, longint end_bit);
    bit good;
    int first;
    first = int'((end_bit - 16) / 4);
    good  = lroc_frame::parity_ok(frame) && lroc_frame::code_known(frame[15:12]);
    if (good && frame[15:12] == `LROC_CODE_TRIGGER && frame[11:8] == 0) good = 1'b0;
    if (good && frame[15:12] == `LROC_CODE_SYNC && frame != `LROC_SYNC_FRAME) good = 1'b0;
    if (good && frame[15:12] == `LROC_CODE_DATA) begin
      if (access_code == 0 || frame[3:2] != 2'(expected_index())) good = 1'b0;
    end
    if (access_code != 0 && !(good && frame[15:12] == `LROC_CODE_DATA)) begin
      dropped++;
      access_code = 0;
      add(first, frame, "access_aborted");
      events[$].chip = access_chip;
    end
    if (!good) begin
      dropped++;
      bad_run++;
      add(first, frame, "bad");
      // The search starts again with the frames that begin after the first
      // crossing of this frame, which may overlap it (section 4.2).
      if (bad_run == `LROC_UNLOCK_BAD) begin
        dropped++;
        restart();
        shift       = frame;
        fresh_bits  = 16;
        search_from = first + 1;
        add(first, frame, "unlock");
      end
      return;
    end
    bad_run = 0;
    case (frame[15:12])
      `LROC_CODE_SYNC: ;
      `LROC_CODE_REG_WRITE, `LROC_CODE_REG_READ: begin
        access_code = frame[15:12];
        access_step = 0;
        access_chip = frame[11:8];
      end
      `LROC_CODE_DATA: begin
        case (access_step)
          0:       access_addr = frame[11:4];
          1:       access_high = frame[11:4];
          default: ;
        endcase
        access_step++;
        if (access_code == `LROC_CODE_REG_READ) begin
          access_code = 0;
          add(first, frame, "reg_read");
          events[$].address = access_addr;
          events[$].chip    = access_chip;
          events[$].last    = int'((end_bit - 1) / 4);
        end else if (access_step == 3) begin
          access_code = 0;
          add(first, frame, "write_done");
          events[$].address = access_addr;
          events[$].data    = {access_high[7:0], frame[11:4]};
          events[$].chip    = access_chip;
        end
      end
      default: begin
        add(first, frame, lroc_frame::name(frame[15:12]));
        events[$].last = int'((end_bit - 1) / 4);
        if (frame[15:12] == `LROC_CODE_READ_REQ || frame[15:12] == `LROC_CODE_CLEAR)
          events[$].chip = frame[11:8];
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
