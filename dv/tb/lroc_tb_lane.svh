// =============================================================================
// lroc_tb_lane.svh : scrambler, gearbox, block lock and lane merge
// =============================================================================

// -----------------------------------------------------------------------------
// Blocks
// -----------------------------------------------------------------------------
class lroc_block;
  int        lane;
  bit [ 1:0] header;
  bit [63:0] payload;
  int        crossing;
  int        number;
  longint    position;
  bit        unsure   = 1'b0;

  function bit is_data();
    return header == `LROC_SYNC_DATA;
  endfunction

  function bit [7:0] block_type();
    return payload[63:56];
  endfunction

  // chip ID of a control block other than idle, or of a tagged data block;
  // -1 where the format carries none
  function int chip(bit tagged_format);
    if (is_data()) return tagged_format ? int'(payload[`LROC_TB_ID]) : -1;
    case (block_type())
      `LROC_BT_REGISTER:    return payload[`LROC_RB_ID];
      `LROC_BT_MONITOR:     return payload[`LROC_MB_ID];
      `LROC_BT_LUMI_HEADER: return payload[`LROC_LH_ID];
      `LROC_BT_LUMI_DATA:   return payload[`LROC_LD_ID];
      `LROC_BT_BREAK:       return payload[`LROC_BRK_ID];
      default:              return -1;
    endcase
  endfunction

  function bit start();
    return is_data() && payload[`LROC_TB_START];
  endfunction
endclass

// -----------------------------------------------------------------------------
// Self-synchronous scrambler x^58 + x^39 + 1 (section 7.2)
// -----------------------------------------------------------------------------
// state[0] is the last scrambled bit, so state[38] and state[57] lie 39 and 58
// bits back.
class lroc_scrambler;
  bit [57:0] state;

  function new();
    state = `LROC_SCR_SEED;
  endfunction

  function bit [63:0] scramble(bit [63:0] data);
    bit [63:0] out;
    for (int i = 63; i >= 0; i--) begin
      out[i] = data[i] ^ state[`LROC_SCR_TAP_A] ^ state[`LROC_SCR_TAP_B];
      state  = {state[56:0], out[i]};
    end
    return out;
  endfunction

  function bit [63:0] descramble(bit [63:0] line);
    bit [63:0] out;
    for (int i = 63; i >= 0; i--) begin
      out[i] = line[i] ^ state[`LROC_SCR_TAP_A] ^ state[`LROC_SCR_TAP_B];
      state  = {state[56:0], line[i]};
    end
    return out;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Transmit gearbox, used by the self-test only
// -----------------------------------------------------------------------------
class lroc_lane_tx;
  bit            stream[$];
  lroc_scrambler scrambler;

  function new();
    scrambler = new;
  endfunction

  function void send(bit [1:0] header, bit [63:0] payload);
    bit [63:0] line;
    line = scrambler.scramble(payload);
    stream.push_back(header[1]);
    stream.push_back(header[0]);
    for (int i = 63; i >= 0; i--) stream.push_back(line[i]);
  endfunction

  function void send_idle();
    send(`LROC_SYNC_CTRL, {`LROC_BT_IDLE, 56'd0});
  endfunction

  function bit [31:0] word();
    bit [31:0] w;
    while (stream.size() < 32) send_idle();
    for (int i = 31; i >= 0; i--) w[i] = stream.pop_front();
    return w;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Lane receiver: gearbox, block lock and descrambler
// -----------------------------------------------------------------------------
class lroc_lane_rx;
  int            lane;
  bit            buffer[$];
  longint        base_bit       = 0;
  longint        total_bits     = 0;
  int            start_crossing = -1;
  bit            locked         = 1'b0;
  lroc_scrambler descrambler;
  int            lock_blocks    = 24;
  longint        last_scan      = -1000;
  int            block_count    = 0;
  int            blocks_at_lock = 0;
  int            lock_count     = 0;
  int            lock_losses    = 0;
  bit            restart_allowed = 1'b0;
  lroc_block     out[$];

  // A receiver joining mid-stream drops the first skip bits of its first word
  // and cannot descramble its first block, which it marks unsure.
  bit            mid_stream      = 1'b0;
  int            skip            = 0;
  longint        origin          = 0;

  function new(int lane, bit mid_stream = 1'b0, int skip = 0);
    this.lane       = lane;
    this.mid_stream = mid_stream;
    this.skip       = skip;
    descrambler     = new;
  endfunction

  function int crossing_of(longint bit_index);
    return int'((origin + bit_index) / 32);
  endfunction

  function void push_word(int crossing, bit [31:0] w);
    int first;
    first = 31;
    if (start_crossing < 0) begin
      start_crossing = crossing;
      origin         = 32 * longint'(crossing) + skip;
      first          = 31 - skip;
    end else if (crossing_of(total_bits) != crossing) begin
      lroc_report::error($sformatf("lane %0d receiver missed a word", lane));
    end
    for (int i = first; i >= 0; i--) buffer.push_back(w[i]);
    total_bits += first + 1;
    if (!locked) search();
    if (locked) extract();
  endfunction

  function bit header_ok(int position);
    return buffer[position] != buffer[position+1];
  endfunction

  // Lock once lock_blocks valid headers follow each other at one alignment,
  // then decode back to the first of them, so no block is lost to the search.
  function void search();
    int best_start;
    best_start = -1;
    if (total_bits - last_scan < 66) return;
    last_scan = total_bits;
    for (int offset = 0; offset < 66; offset++) begin
      int last;
      int run;
      int position;
      if (offset + 66 > buffer.size()) break;
      last     = (buffer.size() - offset) / 66 - 1;
      run      = 0;
      position = offset + 66 * last;
      while (position >= 0 && header_ok(position)) begin
        run++;
        position -= 66;
      end
      if (run >= lock_blocks) begin
        if (best_start >= 0) begin
          lroc_report::error($sformatf("lane %0d: two block alignments look valid", lane));
        end
        best_start = position + 66;
      end
    end
    if (best_start < 0) begin
      // keep the search window bounded while the lane sends zeros
      while (buffer.size() > 66 * (lock_blocks + 8)) begin
        void'(buffer.pop_front());
        base_bit++;
      end
      return;
    end
    for (int k = 0; k < best_start; k++) void'(buffer.pop_front());
    base_bit += best_start;
    locked = 1'b1;
    lock_count++;
    blocks_at_lock = block_count;
    descrambler = new;
    lroc_report::debug($sformatf("lane %0d%s locked, first block at crossing %0d bit %0d", lane,
                                 mid_stream ? " (mid-stream)" : "", crossing_of(base_bit),
                                 (origin + base_bit) % 32));
    if (!mid_stream && (origin + base_bit) % 32 != 0)
      lroc_report::error($sformatf(
          "lane %0d: first block after the zero words does not start a word (bit %0d)", lane,
          base_bit % 32));
  endfunction

  function void extract();
    while (locked && buffer.size() >= 66) begin
      lroc_block block;
      bit [63:0] line;
      if (!header_ok(0)) begin
        lock_losses++;
        if (!restart_allowed)
          lroc_report::error($sformatf("lane %0d: invalid sync header at crossing %0d, lock lost",
                                       lane, crossing_of(base_bit)));
        locked    = 1'b0;
        last_scan = -1000;
        return;
      end
      block          = new;
      block.lane     = lane;
      block.header   = {buffer[0], buffer[1]};
      block.crossing = crossing_of(base_bit);
      block.position = origin + base_bit;
      block.unsure   = mid_stream && block_count == blocks_at_lock;
      block.number   = block_count++;
      for (int i = 0; i < 64; i++) line[63-i] = buffer[2+i];
      block.payload = descrambler.descramble(line);
      for (int k = 0; k < 66; k++) void'(buffer.pop_front());
      base_bit += 66;
      out.push_back(block);
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Lane merge (section 7.3) and service blocks (section 7.4)
// -----------------------------------------------------------------------------
class lroc_service_block;
  bit [ 7:0] block_type;
  int        address;
  int        data;
  int        status;
  int        bunch;
  int        crossing;
  int        lane;
  int        chip;
endclass

class lroc_block_list;
  lroc_block items[$];
endclass

// Lane 0 of a chip with forwarding also carries the blocks of the merging
// input (section 12.6). A block is foreign when it carries another chip's ID,
// or is a break block, and it goes to foreign[$] in lane 0 order, where
// lroc_tagged_rx decodes it. Foreign blocks fill non-service slots of lane 0
// and enter neither the striping nor the data and service counts. A foreign
// block is an error unless accept_foreign is set.
class lroc_lane_merge;
  int                n_active = 1;
  lroc_block_list    per_lane[4];
  longint            next_k   = 0;
  lroc_block         merged[$];
  lroc_service_block services[$];
  int                idle_blocks = 0;
  int                data_blocks = 0;
  int                idle_per_lane[4];
  int                data_per_lane[4];
  int                service_history[$];
  lroc_block         lumi_blocks[$];

  // own chip ID and block format, from the chip's last periphery reset
  int                chip_id        = 0;
  bit                tagged_format         = 1'b0;
  bit                accept_foreign = 1'b0;
  lroc_block         foreign[$];
  int                foreign_blocks = 0;
  int                break_blocks   = 0;
  int                start_blocks   = 0;

  function new();
    foreach (per_lane[k]) per_lane[k] = new;
  endfunction

  function void restart(int n);
    n_active = n;
    next_k   = 0;
    foreach (per_lane[k]) per_lane[k].items.delete();
  endfunction

  function bit is_foreign(lroc_block block);
    int id;
    if (!block.is_data() && block.block_type() == `LROC_BT_BREAK) return 1'b1;
    id = block.chip(tagged_format);
    return id >= 0 && id != chip_id;
  endfunction

  // register and monitoring blocks of any chip
  static function lroc_service_block service_of(lroc_block block);
    lroc_service_block service;
    service            = new;
    service.block_type = block.block_type();
    service.crossing   = block.crossing;
    service.lane       = block.lane;
    if (block.block_type() == `LROC_BT_REGISTER) begin
      service.address = block.payload[55:48];
      service.data    = block.payload[47:32];
      service.chip    = block.payload[`LROC_RB_ID];
      if (block.payload[27:0] != 0) lroc_report::error("register block low bits not zero");
    end else begin
      service.status  = block.payload[55:40];
      service.bunch   = block.payload[39:28];
      service.address = block.payload[27:20];
      service.data    = block.payload[19:4];
      service.chip    = block.payload[`LROC_MB_ID];
    end
    return service;
  endfunction

  function void take(lroc_block block);
    if (is_foreign(block)) begin
      take_foreign(block);
      return;
    end
    if (block.is_data()) begin
      if (block.lane >= n_active)
        lroc_report::error($sformatf("data block on inactive lane %0d", block.lane));
      per_lane[block.lane].items.push_back(block);
      data_blocks++;
      data_per_lane[block.lane]++;
      if (block.start()) start_blocks++;
      if (block.lane == 0) note_lane0(1'b0);
    end else begin
      case (block.block_type())
        `LROC_BT_IDLE: begin
          idle_blocks++;
          idle_per_lane[block.lane]++;
          if (block.payload[55:0] != 0)
            lroc_report::error($sformatf("idle block on lane %0d carries %h", block.lane,
                                         block.payload));
          if (block.lane == 0) note_lane0(1'b0);
        end
        `LROC_BT_LUMI_HEADER, `LROC_BT_LUMI_DATA: begin
          if (block.lane != 0)
            lroc_report::error($sformatf("luminosity block on lane %0d", block.lane));
          else note_lane0(1'b1);
          lumi_blocks.push_back(block);
        end
        `LROC_BT_REGISTER, `LROC_BT_MONITOR: begin
          if (block.lane != 0)
            lroc_report::error($sformatf("service block on lane %0d", block.lane));
          else note_lane0(1'b1);
          services.push_back(service_of(block));
        end
        default:
          lroc_report::error($sformatf("control block of unknown type %h on lane %0d",
                                       block.block_type(), block.lane));
      endcase
    end
    while (per_lane[int'(next_k % n_active)].items.size() > 0) begin
      merged.push_back(per_lane[int'(next_k % n_active)].items.pop_front());
      next_k++;
    end
  endfunction

  function void take_foreign(lroc_block block);
    string what;
    what = block.is_data() ? "data block" : $sformatf("control block of type %h",
                                                       block.block_type());
    if (block.lane != 0) begin
      lroc_report::error($sformatf("%s of chip %0d on lane %0d of chip %0d", what,
                                   block.chip(tagged_format), block.lane, chip_id));
      return;
    end
    if (!accept_foreign)
      lroc_report::error($sformatf("lane 0 of chip %0d sends a %s of chip %0d (%h) at crossing %0d",
                                   chip_id, what, block.chip(tagged_format), block.payload,
                                   block.crossing));
    if (!block.is_data() && block.block_type() == `LROC_BT_BREAK) break_blocks++;
    foreign_blocks++;
    foreign.push_back(block);
    note_lane0(1'b0);
  endfunction

  // At most one service block in any eight blocks of lane 0.
  function void note_lane0(bit service);
    if (service) begin
      foreach (service_history[k])
        if (service_history[k])
          lroc_report::error("lane 0 sent a service block within seven blocks of another");
    end
    service_history.push_back(service);
    if (service_history.size() > 7) void'(service_history.pop_front());
  endfunction
endclass
