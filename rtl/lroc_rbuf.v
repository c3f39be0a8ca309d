// =============================================================================
// lroc_rbuf.v : region hit buffer with expiry and tagging
// =============================================================================
`include "lroc_defs.vh"

module lroc_rbuf (
    input  wire                                          clk_bx,
    input  wire                                          rst,
    input  wire                                          flush,
    input  wire                                          masked,
    input  wire [                     `LROC_STAMP_W-1:0] latency_eff,
    input  wire                                          tb_valid,
    input  wire [                       `LROC_TAG_W-1:0] tb_tag,
    input  wire [                    `LROC_OFFSET_W-1:0] tb_offset,
    input  wire [                        `LROC_OP_W-1:0] op,
    input  wire [                       `LROC_TAG_W-1:0] op_tag,
    input  wire                                          reload,
    input  wire [                     `LROC_STAMP_W-1:0] reload_stamp,
    input  wire                                          reload_flush,
    input  wire                                          drain_active,
    input  wire [                       `LROC_TAG_W-1:0] drain_tag,
    output wire                                          drain_req,
    input  wire                                          drain_grant,
    output wire [                    `LROC_RECORD_W-1:0] drain_record,
    output wire [                      `LROC_LOSS_W-1:0] loss,
    output wire [                      `LROC_LOSS_W-1:0] dropped,
    input  wire [                       `LROC_MAP_W-1:0] hit_map,
    output wire                                          hit_formed,
    output wire                                          hit_stored,
    output wire [                     `LROC_ENTRY_W-1:0] hit_entry,
    input  wire [              `LROC_PIX_PER_REGION-1:0] tot_we,
    input  wire [`LROC_PIX_PER_REGION*`LROC_ENTRY_W-1:0] tot_entry,
    input  wire [  `LROC_PIX_PER_REGION*`LROC_TOT_W-1:0] tot_value,
    output wire [                     `LROC_ENTRIES-1:0] entry_held,
    output wire [                     `LROC_STAMP_W-1:0] stamp
);

  localparam ENTRIES = `LROC_ENTRIES;
  localparam PIXELS = `LROC_PIX_PER_REGION;
  localparam ENTRY_W = `LROC_ENTRY_W;
  localparam KEY_W = `LROC_STAMP_W;
  localparam TAG_W = `LROC_TAG_W;
  localparam OFFSET_W = `LROC_OFFSET_W;
  localparam TOT_W = `LROC_TOT_W;
  localparam LOSS_W = `LROC_LOSS_W;
  localparam KEY_PAD_W = KEY_W - TAG_W - OFFSET_W;
  localparam COLUMN_W = ENTRIES * TOT_W;
  localparam SHIFT_W = ENTRY_W + 2;
  localparam HELD_W = 1 << ENTRY_W;

  localparam [KEY_W-1:0] STAMP_ONE = 1;
  localparam [ENTRIES-1:0] ENTRY_ONE = 1;
  localparam [LOSS_W-1:0] LOSS_ZERO = 0;
  localparam [COLUMN_W-1:0] NIBBLE = {{(COLUMN_W - TOT_W) {1'b0}}, {TOT_W{1'b1}}};

  // entries whose index has bit b set, for one-hot to binary encoding
  localparam [ENTRIES-1:0] INDEX_BIT0 = 6'b10_1010;
  localparam [ENTRIES-1:0] INDEX_BIT1 = 6'b00_1100;
  localparam [ENTRIES-1:0] INDEX_BIT2 = 6'b11_0000;

  // ---------------------------------------------------------------------------
  // Stamp counter
  // ---------------------------------------------------------------------------
  reg  [KEY_W-1:0] stamp_reg;
  reg  [KEY_W-1:0] stamp_next;
  reg              stamp_valid_reg;
  reg              stamp_valid_next;
  wire [KEY_W-1:0] stamp_plus;
  wire [KEY_W-1:0] stamp_expire;
  wire             stamp_jump;

  assign stamp_plus   = stamp_reg + STAMP_ONE;
  assign stamp_expire = stamp_reg - latency_eff;
  assign stamp_jump   = reload & (reload_flush | (reload_stamp != stamp_plus));
  assign stamp        = stamp_reg;

  always @* begin
    stamp_next = stamp_plus;
    if (reload) stamp_next = reload_stamp;
    if (rst) stamp_next = {KEY_W{1'b0}};
  end

  always @* begin
    stamp_valid_next = stamp_valid_reg;
    if (reload) stamp_valid_next = 1'b1;
    if (rst | flush) stamp_valid_next = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Entry storage
  // ---------------------------------------------------------------------------
  // The state of entry e is {tagged_reg[e], hit_reg[e]}, which is one of
  // LROC_ENTRY_FREE, LROC_ENTRY_HIT and LROC_ENTRY_TAGGED. The key holds the
  // stamp while an entry is Hit and {offset, tag} once it is Tagged. ToT codes
  // are kept per pixel with one nibble per entry. A fired pixel never holds
  // code 0, so the hit map is not stored.
  reg     [ ENTRIES-1:0] hit_reg;
  wire    [ ENTRIES-1:0] hit_next;
  reg     [ ENTRIES-1:0] tagged_reg;
  wire    [ ENTRIES-1:0] tagged_next;
  reg     [   KEY_W-1:0] key_reg     [0:ENTRIES-1];
  reg     [   KEY_W-1:0] key_next    [0:ENTRIES-1];
  reg     [COLUMN_W-1:0] tot_reg     [ 0:PIXELS-1];
  reg     [COLUMN_W-1:0] tot_next    [ 0:PIXELS-1];
  integer                store_index;

  always @(posedge clk_bx) begin
    stamp_reg       <= stamp_next;
    stamp_valid_reg <= stamp_valid_next;
    hit_reg         <= hit_next;
    tagged_reg      <= tagged_next;
    for (store_index = 0; store_index < ENTRIES; store_index = store_index + 1) begin
      key_reg[store_index] <= key_next[store_index];
    end
    for (store_index = 0; store_index < PIXELS; store_index = store_index + 1) begin
      tot_reg[store_index] <= tot_next[store_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Key compares
  // ---------------------------------------------------------------------------
  reg     [ENTRIES-1:0] expire_vec;
  reg     [ENTRIES-1:0] op_match_vec;
  reg     [ENTRIES-1:0] drain_match_vec;
  reg     [ENTRIES-1:0] offset_low_vec;
  reg     [ENTRIES-1:0] offset_high_vec;
  integer               compare_index;

  always @* begin
    for (compare_index = 0; compare_index < ENTRIES; compare_index = compare_index + 1) begin
      expire_vec[compare_index]      = (key_reg[compare_index] == stamp_expire);
      op_match_vec[compare_index]    = (key_reg[compare_index][TAG_W-1:0] == op_tag);
      drain_match_vec[compare_index] = (key_reg[compare_index][TAG_W-1:0] == drain_tag);
      offset_low_vec[compare_index]  = key_reg[compare_index][TAG_W];
      offset_high_vec[compare_index] = key_reg[compare_index][TAG_W+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing operations
  // ---------------------------------------------------------------------------
  wire               keep;
  wire               drop_one;
  wire               drop_but;
  wire               drop_all;
  wire               tb_drop;
  wire [ENTRIES-1:0] free_vec;
  wire [ENTRIES-1:0] drop_match;
  wire [ENTRIES-1:0] stay_vec;
  wire [ENTRIES-1:0] tag_set_vec;
  wire [ENTRIES-1:0] jump_vec;
  wire [ENTRIES-1:0] request_vec;
  wire [ENTRIES-1:0] request_first;
  wire [ENTRIES-1:0] grant_vec;
  wire [ENTRIES-1:0] drop_vec;
  wire [ENTRIES-1:0] free_first;
  wire [ENTRIES-1:0] take_vec;
  wire               hit_try;
  wire               hit_lost;

  // rst, flush and masked free every entry without counting
  assign keep = ~(rst | flush | masked);
  assign drop_one = (op == `LROC_OP_DROP_ONE);
  assign drop_but = (op == `LROC_OP_DROP_ALL_BUT);
  assign drop_all = (op == `LROC_OP_DROP_ALL);
  assign tb_drop = drop_all | (drop_one & (tb_tag == op_tag)) | (drop_but & (tb_tag != op_tag));
  assign drop_match    = {ENTRIES{drop_all}} |
                         ({ENTRIES{drop_one}} & op_match_vec) |
                         ({ENTRIES{drop_but}} & ~op_match_vec);

  // expiry and reload
  assign stay_vec = hit_reg & ~expire_vec & {ENTRIES{keep}};
  assign entry_held = stay_vec & {ENTRIES{~stamp_jump}};
  assign jump_vec = stay_vec & {ENTRIES{stamp_jump}};
  assign tag_set_vec = hit_reg & expire_vec & {ENTRIES{keep & tb_valid}};

  // drain and drops
  assign request_vec = tagged_reg & drain_match_vec & {ENTRIES{keep & drain_active}};
  assign request_first = request_vec & (~request_vec + ENTRY_ONE);
  assign grant_vec = request_first & {ENTRIES{drain_grant}};
  assign drain_req = |request_vec;
  assign drop_vec      = (tagged_reg & drop_match & ~grant_vec & {ENTRIES{keep}}) |
                         (tag_set_vec & {ENTRIES{tb_drop}});

  // allocation
  assign free_vec = ~(hit_reg | tagged_reg);
  assign free_first = free_vec & (~free_vec + ENTRY_ONE);
  assign hit_try = (|hit_map) & stamp_valid_reg & keep;
  assign hit_formed = hit_try;
  assign hit_stored = hit_try & (|free_vec) & ~stamp_jump;
  assign hit_lost = hit_try & ~hit_stored;
  assign take_vec = free_first & {ENTRIES{hit_stored}};
  assign hit_entry = {
    |(free_first & INDEX_BIT2), |(free_first & INDEX_BIT1), |(free_first & INDEX_BIT0)
  };

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  integer next_index;

  assign hit_next = entry_held | take_vec;
  assign tagged_next = (tagged_reg & ~drop_match & ~grant_vec & {ENTRIES{keep}}) |
                       (tag_set_vec & {ENTRIES{~tb_drop}});

  always @* begin
    for (next_index = 0; next_index < ENTRIES; next_index = next_index + 1) begin
      key_next[next_index] = take_vec[next_index]    ? stamp_reg :
                             tag_set_vec[next_index] ? {{KEY_PAD_W{1'b0}}, tb_offset, tb_tag} :
                                                       key_reg[next_index];
    end
  end

  // A new entry writes every pixel's nibble, 15 for a fired pixel and 0 for
  // the others. A falling edge replaces the nibble of its entry while held.
  wire    [  HELD_W-1:0] held_pad;
  wire    [ SHIFT_W-1:0] alloc_shift;
  wire    [COLUMN_W-1:0] alloc_mask;
  reg     [ SHIFT_W-1:0] write_shift;
  reg     [COLUMN_W-1:0] write_mask;
  integer                write_index;

  assign held_pad    = {{(HELD_W - ENTRIES) {1'b0}}, entry_held};
  assign alloc_shift = {hit_entry, 2'b00};
  assign alloc_mask  = hit_stored ? (NIBBLE << alloc_shift) : {COLUMN_W{1'b0}};

  always @* begin
    for (write_index = 0; write_index < PIXELS; write_index = write_index + 1) begin
      write_shift = {tot_entry[write_index*ENTRY_W+:ENTRY_W], 2'b00};
      write_mask = (tot_we[write_index] & held_pad[tot_entry[write_index*ENTRY_W+:ENTRY_W]]) ?
          (NIBBLE << write_shift) : {COLUMN_W{1'b0}};
      tot_next[write_index] = (tot_reg[write_index] & ~(write_mask | alloc_mask)) |
          (({{(COLUMN_W - TOT_W) {1'b0}}, tot_value[write_index*TOT_W+:TOT_W]} << write_shift) &
           write_mask) |
          ({COLUMN_W{hit_map[write_index]}} & alloc_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Drain record
  // ---------------------------------------------------------------------------
  wire    [     ENTRY_W-1:0] request_entry;
  wire    [     SHIFT_W-1:0] request_shift;
  reg     [PIXELS*TOT_W-1:0] record_tot;
  reg     [      PIXELS-1:0] record_map;
  // Only the low nibble of each shifted column is the record.
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [    COLUMN_W-1:0] record_column;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                    record_index;

  assign request_entry = {
    |(request_first & INDEX_BIT2), |(request_first & INDEX_BIT1), |(request_first & INDEX_BIT0)
  };
  assign request_shift = {request_entry, 2'b00};

  always @* begin
    for (record_index = 0; record_index < PIXELS; record_index = record_index + 1) begin
      record_column = tot_reg[record_index] >> request_shift;
      record_tot[record_index*TOT_W+:TOT_W] = record_column[TOT_W-1:0];
      record_map[record_index] = |record_column[TOT_W-1:0];
    end
  end

  assign drain_record = {`LROC_RECORD_W{drain_req}} &
      {record_map, record_tot, |(request_first & offset_high_vec), |(request_first & offset_low_vec)};

  // ---------------------------------------------------------------------------
  // Loss and drop counts
  // ---------------------------------------------------------------------------
  wire [LOSS_W-1:0] jump_count;
  wire [LOSS_W-1:0] drop_count;

  assign jump_count = LOSS_ZERO + jump_vec[0] + jump_vec[1] + jump_vec[2] + jump_vec[3] +
                      jump_vec[4] + jump_vec[5];
  assign drop_count = LOSS_ZERO + drop_vec[0] + drop_vec[1] + drop_vec[2] + drop_vec[3] +
                      drop_vec[4] + drop_vec[5];
  assign loss = jump_count + {{(LOSS_W - 1) {1'b0}}, hit_lost};
  assign dropped = drop_count;

endmodule
