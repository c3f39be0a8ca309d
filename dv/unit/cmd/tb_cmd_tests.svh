// =============================================================================
// tb_cmd_tests.svh : directed and random tests of the command decoder
// =============================================================================

  // ---------------------------------------------------------------------------
  // Stimulus pieces
  // ---------------------------------------------------------------------------
  localparam bit [7:0] LINE_REGS[4] = '{
      `LROC_REG_LATENCY, `LROC_REG_INJ_CTRL, `LROC_REG_INJ_DELAY, `LROC_REG_INJ_WIDTH};
  localparam bit [7:0] PLAIN_REGS[4] = '{
      `LROC_REG_WINDOW, `LROC_REG_ORBIT, `LROC_REG_MON_INTERVAL, `LROC_REG_ID};

  // replacement kinds for a data slot
  typedef enum int {
    R_PARITY,
    R_UNKNOWN,
    R_INDEX,
    R_SYNC,
    R_TRIGGER,
    R_BCR,
    R_WRITE,
    R_READ,
    R_REQUEST,
    R_CLEAR,
    R_ECR,
    R_INJECT,
    R_EMPTY_TRIGGER,
    R_BAD_SYNC,
    R_KINDS
  } replace_e;

  function automatic bit [3:0] pick_code(int k);
    case (k)
      0: return `LROC_CODE_TRIGGER;
      1: return `LROC_CODE_READ_REQ;
      2: return `LROC_CODE_CLEAR;
      3: return `LROC_CODE_BCR;
      4: return `LROC_CODE_ECR;
      5: return `LROC_CODE_REG_WRITE;
      6: return `LROC_CODE_REG_READ;
      7: return `LROC_CODE_INJECT;
      default: return `LROC_CODE_SYNC;
    endcase
  endfunction

  function automatic bit [3:0] random_pattern();
    return 4'($urandom_range(1, 15));
  endfunction

  // an ID for the chip, for another chip or for every chip
  function automatic bit [3:0] random_id();
    case ($urandom_range(0, 3))
      0: return model.own_id;
      1: return BROADCAST_ID;
      2: return other_id(model.own_id);
      default: return 4'($urandom);
    endcase
  endfunction

  function automatic bit [7:0] random_addr();
    case ($urandom_range(0, 3))
      0: return LINE_REGS[$urandom_range(0, 3)];
      1: return PLAIN_REGS[$urandom_range(0, 3)];
      default: return 8'($urandom);
    endcase
  endfunction

  // parity, unknown code, empty trigger, code 0xF other than sync, stray data
  function automatic bit [15:0] bad_frame_of(int kind);
    bit [15:0] f;
    case (kind)
      0: return f_bad_parity(encode(pick_code($urandom_range(0, 8)), 10'($urandom)));
      1: return f_unknown();
      2: return f_trigger(4'd0, 6'($urandom));
      3: begin
        f = encode(`LROC_CODE_SYNC, 10'($urandom));
        return f == SYNC ? 16'hF000 : f;
      end
      default: return f_data(8'($urandom), 2'($urandom));
    endcase
  endfunction

  // a good frame of one command, ID and tag drawn at random
  function automatic bit [15:0] good_frame(bit [3:0] code);
    case (code)
      `LROC_CODE_TRIGGER: return f_trigger(random_pattern(), 6'($urandom));
      `LROC_CODE_READ_REQ: return f_request(random_id(), 6'($urandom));
      `LROC_CODE_CLEAR: return f_clear(random_id());
      `LROC_CODE_BCR: return f_bcr();
      `LROC_CODE_ECR: return f_ecr();
      `LROC_CODE_INJECT: return f_inject();
      `LROC_CODE_REG_WRITE: return f_write(random_id());
      `LROC_CODE_REG_READ: return f_read(random_id());
      default: return SYNC;
    endcase
  endfunction

  // the frame placed in a data slot that expects index want
  function automatic bit [15:0] replacement(replace_e kind, bit [1:0] want);
    case (kind)
      R_PARITY: return f_bad_parity(f_data(8'($urandom), want));
      R_UNKNOWN: return f_unknown();
      R_INDEX: begin
        bit [1:0] index;
        do index = 2'($urandom); while (index == want);
        return f_data(8'($urandom), index);
      end
      R_SYNC: return SYNC;
      R_TRIGGER: return f_trigger(random_pattern(), 6'($urandom));
      R_BCR: return f_bcr();
      R_WRITE: return f_write(random_id());
      R_READ: return f_read(random_id());
      R_REQUEST: return f_request(random_id(), 6'($urandom));
      R_CLEAR: return f_clear(random_id());
      R_ECR: return f_ecr();
      R_INJECT: return f_inject();
      R_EMPTY_TRIGGER: return f_trigger(4'd0, 6'($urandom));
      default: return bad_frame_of(3);
    endcase
  endfunction

  function automatic bit [1:0] slot_index(int slot);
    return slot == 1 ? INDEX_ADDR : slot == 2 ? INDEX_HIGH : INDEX_LOW;
  endfunction

  // the frames of an access, first frame and data frames
  function automatic void access_frames(bit write, bit [3:0] id, bit [7:0] addr,
                                        bit [15:0] value, output bit [15:0] frames[4],
                                        output int count);
    frames[0] = write ? f_write(id) : f_read(id);
    frames[1] = f_data(addr, INDEX_ADDR);
    frames[2] = f_data(value[15:8], INDEX_HIGH);
    frames[3] = f_data(value[7:0], INDEX_LOW);
    count = write ? 4 : 2;
  endfunction

  // reset at crossing c for len crossings
  task automatic reset_at(int c, int len, bit [3:0] new_strap, bit keep_stream = 1'b0);
    run_to(c);
    reset_chip(len, new_strap, keep_stream);
  endtask

  // ---------------------------------------------------------------------------
  // Every command with the chip's own ID, another ID and ID 15
  // ---------------------------------------------------------------------------
  task automatic test_commands(int id);
    for (int round = 0; round < 4; round++) begin
      bit [3:0] ids[3];
      start_up(id, round == 0 ? 0 : -1);
      ids = '{id, other_id(id), BROADCAST_ID};
      foreach (ids[i]) begin
        int executed0[bit [3:0]];
        int ignored0[bit [3:0]];
        bit mine = ids[i] == id || ids[i] == BROADCAST_ID;
        bit [7:0] addr = PLAIN_REGS[$urandom_range(0, 3)];
        for (int k = 0; k < 9; k++) begin
          executed0[pick_code(k)] = model.executed(pick_code(k));
          ignored0[pick_code(k)] = model.ignored(pick_code(k));
        end
        void'(send(f_trigger(random_pattern(), 6'($urandom))));
        void'(send(f_request(ids[i], 6'($urandom))));
        void'(send(f_clear(ids[i])));
        void'(send_write(ids[i], addr, 16'($urandom)));
        void'(send_read(ids[i], addr));
        void'(send(f_bcr()));
        void'(send(f_ecr()));
        void'(send(f_inject()));
        void'(send(SYNC));
        void'(send(f_trigger(4'b1111, 6'($urandom))));
        flush();
        for (int k = 0; k < 9; k++) begin
          bit [3:0] code = pick_code(k);
          int want = code == `LROC_CODE_TRIGGER ? 2 : 1;
          int got = model.executed(code) - executed0[code];
          if (code inside {`LROC_CODE_READ_REQ, `LROC_CODE_CLEAR, `LROC_CODE_REG_WRITE,
                           `LROC_CODE_REG_READ} && !mine) begin
            want = 0;
            hand(model.ignored(code) - ignored0[code] == 1, $sformatf(
                 "strap %0d: command %h to ID %0d ignored", id, code, ids[i]));
          end
          // filler syncs add to the one sent
          hand(code == `LROC_CODE_SYNC ? got >= want : got == want, $sformatf(
               "strap %0d: command %h to ID %0d executed %0d times", id, code, ids[i], got));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Payload bits outside the fields of a command
  // ---------------------------------------------------------------------------
  task automatic test_ignored_bits();
    bit [3:0] straps[3] = '{4'd0, 4'd14, 4'd15};
    foreach (straps[s]) begin
      start_up(straps[s]);
      for (int i = 0; i < 12; i++) begin
        bit [3:0] id = random_id();
        bit [7:0] addr = random_addr();
        bit [15:0] value = 16'($urandom);
        int bad = model.n_bad;
        int reads = model.executed(`LROC_CODE_REG_READ) + model.ignored(`LROC_CODE_REG_READ);
        void'(send(encode(`LROC_CODE_BCR, 10'($urandom))));
        void'(send(encode(`LROC_CODE_ECR, 10'($urandom))));
        void'(send(encode(`LROC_CODE_INJECT, 10'($urandom))));
        void'(send(encode(`LROC_CODE_CLEAR, {id, 6'($urandom)})));
        void'(send(encode(`LROC_CODE_REG_WRITE, {id, 6'($urandom)})));
        void'(send(f_data(addr, INDEX_ADDR)));
        void'(send(f_data(value[15:8], INDEX_HIGH)));
        void'(send(f_data(value[7:0], INDEX_LOW)));
        void'(send(encode(`LROC_CODE_REG_READ, {id, 6'($urandom)})));
        void'(send(f_data(addr, INDEX_ADDR)));
        flush(2);
        hand(model.n_bad == bad && model.executed(`LROC_CODE_REG_READ) +
             model.ignored(`LROC_CODE_REG_READ) == reads + 1, "frames with payload noise parse");
      end
      flush();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Every kind of frame in every data slot of an access
  // ---------------------------------------------------------------------------
  task automatic test_access_slots();
    bit [3:0] straps[2] = '{4'd14, 4'd0};
    foreach (straps[s]) begin
      start_up(straps[s]);
      for (int write = 1; write >= 0; write--) begin
        for (int slot = 1; slot <= (write ? 3 : 1); slot++) begin
          for (int kind = 0; kind < R_KINDS; kind++) begin
            for (int target = 0; target < 3; target++) begin
              bit [15:0] frames[4];
              bit [15:0] other[4];
              int count;
              int other_count;
              int aborts = model.n_aborts;
              bit [3:0] id = target == 0 ? model.own_id : target == 1 ?
                  other_id(model.own_id) : BROADCAST_ID;
              bit rest = $urandom_range(0, 1);
              access_frames(write, id, random_addr(), 16'($urandom), frames, count);
              for (int k = 0; k < slot; k++) void'(send(frames[k]));
              void'(send(replacement(replace_e'(kind), slot_index(slot))));

              // a new access runs to its end, else the rest of the old one may follow
              if (kind == R_WRITE || kind == R_READ) begin
                access_frames(kind == R_WRITE, 4'd0, random_addr(), 16'($urandom), other,
                              other_count);
                for (int k = 1; k < other_count; k++) void'(send(other[k]));
              end else if (rest) begin
                for (int k = slot + 1; k < count; k++) void'(send(frames[k]));
              end
              void'(send(SYNC));
              flush(2);
              hand(model.n_aborts == aborts + 1, $sformatf(
                   "%s slot %0d, replacement %0d, ID %0d: one abort", write ? "write" : "read",
                   slot, kind, id));
            end
          end
        end
      end
      flush();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Data frames outside an access
  // ---------------------------------------------------------------------------
  task automatic test_outside_data();
    start_up(4'd3);
    for (int round = 0; round < 6; round++) begin
      bit [15:0] frames[4];
      int count;
      int bad = model.n_bad;
      bit [3:0] id = random_id();
      for (int index = 0; index < 4; index++) void'(send(f_data(8'($urandom), index)));
      void'(send(SYNC));

      // after a complete access and after an aborted one
      access_frames(round % 2, id, random_addr(), 16'($urandom), frames, count);
      for (int k = 0; k < count; k++) void'(send(frames[k]));
      void'(send(f_data(8'($urandom), 2'($urandom))));
      void'(send(frames[0]));
      void'(send(f_bcr()));
      for (int k = 1; k < count; k++) void'(send(frames[k]));
      flush(2);
      hand(model.n_bad == bad + 5 + count - 1, $sformatf("round %0d: %0d bad frames", round,
                                                          model.n_bad - bad));
    end

    // data frames as the first frames after the lock
    for (int k = 0; k < 4; k++) begin
      realign($urandom_range(0, 15));
      void'(send(f_data(8'($urandom), k)));
      void'(send(f_data(8'($urandom), 2'd2)));
      flush();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lock lost inside accesses and trigger frames, and relock
  // ---------------------------------------------------------------------------
  task automatic test_lock_loss();
    bit [3:0] straps[3] = '{4'd0, 4'd14, 4'd15};
    foreach (straps[s]) begin
      start_up(straps[s]);
      for (int write = 1; write >= 0; write--) begin
        for (int slot = 1; slot <= (write ? 3 : 1); slot++) begin
          for (int target = 0; target < 3; target++) begin
            bit [15:0] frames[4];
            int count;
            int unlocks = model.n_unlocks;
            bit [3:0] id = target == 0 ? model.own_id : target == 1 ?
                other_id(model.own_id) : BROADCAST_ID;
            access_frames(write, id, random_addr(), 16'($urandom), frames, count);
            for (int k = 0; k < slot; k++) void'(send(frames[k]));

            // a stray data frame could fit the slot, so the first is of another kind
            for (int k = 0; k < UNLOCK_BAD; k++)
              void'(send(bad_frame_of($urandom_range(0, k == 0 ? 3 : 4))));

            // good frames while unlocked do nothing
            void'(send_write(model.own_id, PLAIN_REGS[0], 16'($urandom)));
            void'(send(f_trigger(4'b1111, 6'($urandom))));
            void'(send(f_bcr()));
            flush(2);
            hand(!model.locked && model.n_unlocks == unlocks + 1, $sformatf(
                 "%s slot %0d ID %0d: lock lost once", write ? "write" : "read", slot, id));
            shift_bits($urandom_range(0, 15), 1'b1);
            lock_up();
            void'(send_write(id, random_addr(), 16'($urandom)));
            void'(send_read(id, random_addr()));
            void'(send(f_trigger(random_pattern(), 6'($urandom))));
            flush(2);
          end
        end
      end

      // a trigger frame as the eighth bad frame releases none of its triggers
      for (int k = 0; k < 4; k++) begin
        int triggers = model.n_triggers;
        for (int b = 0; b < UNLOCK_BAD - 1; b++) void'(send(bad_frame_of($urandom_range(0, 4))));
        void'(send(k == 0 ? f_trigger(4'd0, 6'($urandom)) :
                   f_bad_parity(f_trigger(random_pattern(), 6'($urandom)))));
        void'(send(f_trigger(4'b1111, 6'($urandom))));
        flush(2);
        hand(model.n_triggers == triggers && !model.locked, "no trigger of a bad frame");
        realign($urandom_range(0, 15));
      end

      // seven bad frames, a good one, seven more keep the lock
      for (int k = 0; k < 3; k++) begin
        int unlocks = model.n_unlocks;
        for (int b = 0; b < UNLOCK_BAD - 1; b++) void'(send(bad_frame_of($urandom_range(0, 4))));
        void'(send(k == 0 ? SYNC : k == 1 ? f_bcr() : f_trigger(4'b1000, 6'($urandom))));
        for (int b = 0; b < UNLOCK_BAD - 1; b++) void'(send(bad_frame_of($urandom_range(0, 4))));
        void'(send(SYNC));
        flush(2);
        hand(model.locked && model.n_unlocks == unlocks, "a good frame ends the run");
      end

      // sync frames at other offsets while locked are ignored
      for (int k = 1; k < 16; k += 5) begin
        shift_bits(k, 1'b0);
        sync_frames(6);
        flush(2);
        realign($urandom_range(0, 15));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Line registers written to one chip and to every chip
  // ---------------------------------------------------------------------------
  task automatic test_line_registers();
    bit [3:0] straps[3] = '{4'd0, 4'd14, 4'd15};
    foreach (straps[s]) begin
      start_up(straps[s]);
      foreach (LINE_REGS[r]) begin
        bit [3:0] ids[3];
        ids = '{model.own_id, other_id(model.own_id), BROADCAST_ID};
        foreach (ids[i]) begin
          int line_writes = model.n_line_writes;
          int writes = model.executed(`LROC_CODE_REG_WRITE);
          bit mine = ids[i] == model.own_id || ids[i] == BROADCAST_ID;
          void'(send_write(ids[i], LINE_REGS[r], 16'($urandom)));
          void'(send_write(ids[i], PLAIN_REGS[r], 16'($urandom)));
          void'(send_read(ids[i], LINE_REGS[r]));
          void'(send_write(ids[i], LINE_REGS[r], 16'($urandom)));
          flush(2);
          hand(model.n_line_writes - line_writes == (ids[i] == BROADCAST_ID ? 2 : 0), $sformatf(
               "strap %0d: line register %02h written to ID %0d", straps[s], LINE_REGS[r],
               ids[i]));
          hand(model.executed(`LROC_CODE_REG_WRITE) - writes ==
               (ids[i] == BROADCAST_ID ? 3 : mine ? 1 : 0), $sformatf(
               "strap %0d: writes to ID %0d around line register %02h", straps[s], ids[i],
               LINE_REGS[r]));
        end
      end
      flush();
    end
  endtask

  // ---------------------------------------------------------------------------
  // First trigger after a reset
  // ---------------------------------------------------------------------------
  task automatic first_case(int variant, bit [3:0] new_strap);
    int firsts = model.n_firsts;
    int len = 1 + variant % 3;
    bit [3:0] pattern;
    reset_chip(len, new_strap);
    hand(model.first_pending, "first trigger pending after the reset");
    sync_frames(LOCK_SYNCS);
    case (variant % 6)
      // one pattern bit, each position in turn
      0: pattern = 4'b1000 >> (variant / 6 % 4);
      // several pattern bits
      1: pattern = variant / 6 % 2 ? 4'b1111 : 4'b0111;
      2: pattern = variant / 6 % 2 ? 4'b0101 : 4'b1010;
      // other commands first
      3: begin
        void'(send_write(model.own_id, PLAIN_REGS[0], 16'($urandom)));
        void'(send_read(BROADCAST_ID, `LROC_REG_STATUS));
        void'(send(f_request(new_strap, 6'd3)));
        void'(send(f_clear(new_strap)));
        void'(send(f_bcr()));
        void'(send(f_ecr()));
        void'(send(f_inject()));
        pattern = random_pattern();
      end
      // bad trigger frames first
      4: begin
        void'(send(f_trigger(4'd0, 6'd9)));
        void'(send(f_bad_parity(f_trigger(4'b1111, 6'd9))));
        void'(send(SYNC));
        pattern = random_pattern();
      end
      // a trigger in the data slot of a write
      default: begin
        void'(send(f_write(model.own_id)));
        pattern = random_pattern();
      end
    endcase
    void'(send(f_trigger(pattern, 6'($urandom))));
    void'(send(f_trigger(random_pattern(), 6'($urandom))));
    void'(send(f_trigger(4'b1111, 6'($urandom))));
    flush();
    hand(model.n_firsts == firsts + 1, $sformatf("variant %0d: one first trigger", variant));
  endtask

  task automatic test_first_trigger();
    bit [3:0] straps[3] = '{4'd0, 4'd14, 4'd15};
    start_up(4'd0);
    for (int variant = 0; variant < 24; variant++) first_case(variant, straps[variant % 3]);

    // a reset while the triggers of a frame are released, and before the first
    for (int k = 0; k < 6; k++) begin
      int f;
      int firsts;
      void'(send(f_trigger(4'b1111, 6'($urandom))));
      f = send(f_trigger(4'b1111, 6'($urandom)));
      firsts = model.n_firsts;
      reset_at(f + DELAY - 2 + k, 1 + k % 2, straps[k % 3], 1'b1);
      sync_frames(LOCK_SYNCS);
      void'(send(f_trigger(4'b0110, 6'($urandom))));
      void'(send(f_trigger(4'b1011, 6'($urandom))));
      flush();
      hand(model.n_firsts > firsts, $sformatf("reset at F + %0d: a first trigger after it",
                                              DELAY - 2 + k));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic and inside accesses, then an access at once
  // ---------------------------------------------------------------------------
  task automatic test_reset_access();
    bit [3:0] straps[3] = '{4'd0, 4'd14, 4'd15};
    start_up(4'd14);
    for (int write = 1; write >= 0; write--) begin
      for (int k = 0; k < (write ? 22 : 14); k++) begin
        bit [15:0] frames[4];
        int count;
        int f;
        int e;
        int reads;
        int writes;
        bit [3:0] next = straps[(k + write) % 3];
        bit [3:0] id = k % 2 ? BROADCAST_ID : model.own_id;

        // an access cut at crossing F + k of its first frame
        sync_frames(1);
        access_frames(write, id, random_addr(), 16'($urandom), frames, count);
        f = send(frames[0]);
        for (int i = 1; i < count; i++) void'(send(frames[i]));
        void'(send(f_trigger(random_pattern(), 6'($urandom))));
        reset_at(f + k, 1 + k % 3, next);

        // syncs from the first crossing after the reset, then the access
        e = now;
        shift_bits(k % 4, 1'b1);
        sync_frames(LOCK_SYNCS);
        reads = model.executed(`LROC_CODE_REG_READ);
        writes = model.executed(`LROC_CODE_REG_WRITE);
        if (k % 3 == 2) void'(send_read(next, random_addr()));
        else void'(send_write(next, PLAIN_REGS[k % 4], 16'($urandom)));
        void'(send(f_trigger(random_pattern(), 6'($urandom))));
        flush();
        if (k % 3 == 2)
          hand(model.executed(`LROC_CODE_REG_READ) == reads + 1, "read after the reset");
        else hand(model.executed(`LROC_CODE_REG_WRITE) == writes + 1, "write after the reset");
        hand(model.n_locks > 0 && model.locked, $sformatf("locked again after the reset at %0d",
                                                          e));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random frame streams
  // ---------------------------------------------------------------------------
  task automatic random_access();
    bit [15:0] frames[4];
    int count;
    int slot;
    access_frames($urandom_range(0, 2) != 0, random_id(), random_addr(), 16'($urandom), frames,
                  count);
    slot = $urandom_range(0, 99) < 25 ? $urandom_range(1, count - 1) : 0;
    for (int k = 0; k < count; k++) begin
      if (k == slot && slot > 0) begin
        void'(send(replacement(replace_e'($urandom_range(0, R_KINDS - 1)), slot_index(k))));
        if ($urandom_range(0, 1)) break;
      end else begin
        void'(send(frames[k]));
      end
    end
  endtask

  task automatic test_random(int cycles);
    bit [3:0] straps[4] = '{4'd0, 4'd14, 4'd15, 4'd7};
    start_up(straps[$urandom_range(0, 3)]);
    while (now < cycles) begin
      int r = $urandom_range(0, 999);
      if (r < 300) begin
        void'(send(good_frame(pick_code($urandom_range(0, 8)))));
      end else if (r < 550) begin
        random_access();
      end else if (r < 700) begin
        void'(send(bad_frame_of($urandom_range(0, 4))));
      end else if (r < 730) begin
        repeat ($urandom_range(UNLOCK_BAD - 2, UNLOCK_BAD + 2))
          void'(send(bad_frame_of($urandom_range(0, 4))));
      end else if (r < 750) begin
        // a flipped bit in a good frame
        bit [15:0] f = good_frame(pick_code($urandom_range(0, 8)));
        f[$urandom_range(0, 15)] ^= 1'b1;
        void'(send(f));
      end else if (r < 770) begin
        realign($urandom_range(0, 15));
      end else if (r < 780) begin
        shift_bits($urandom_range(1, 15), 1'b1);
        sync_frames($urandom_range(0, 6));
      end else if (r < 790) begin
        // reset, in mid-traffic or from an idle line
        bit keep = $urandom_range(0, 1);
        if (!keep) flush(0);
        reset_chip($urandom_range(1, 3), $urandom_range(0, 3) == 0 ? 4'($urandom) :
                   straps[$urandom_range(0, 3)], keep);
        if ($urandom_range(0, 1)) shift_bits($urandom_range(0, 15), 1'b1);
      end else begin
        sync_frames($urandom_range(1, 3));
      end

      // keep the queue short, so that resets fall in mid-traffic
      while (stream.size() > 64) xing();
      if (!model.locked && $urandom_range(0, 3) == 0) sync_frames(LOCK_SYNCS);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Syncs at every distance from the frame that ends the lock
  // ---------------------------------------------------------------------------
  // The eighth bad frame holds x zero bits and the first bits of the first sync
  // frame, which ends x bits after it. Every such window is a bad frame.
  task automatic test_unlock_resync();
    start_up(4'd0, 0);
    for (int o = 0; o < 16; o++) begin
      for (int x = 1; x < 16; x++) begin
        int unlocks;
        align_to(o);
        unlocks = model.n_unlocks;
        repeat (UNLOCK_BAD - 1) void'(send(16'h0000));
        shift_bits(x, 1'b0);
        lock_up();
        hand(model.n_unlocks == unlocks + 1 && model.offset == (o + x) % 16, $sformatf(
             "offset %0d, syncs %0d bits later: locked at offset %0d", o, x, model.offset));
        flush(2);
      end
    end
  endtask
