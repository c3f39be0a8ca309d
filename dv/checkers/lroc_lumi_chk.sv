// =============================================================================
// lroc_lumi_chk.sv : bank, accumulation and readout checks for lroc_lumi
// =============================================================================
`include "lroc_defs.vh"

module lroc_lumi_chk #(
    parameter AW = `LROC_LUMI_AW
) (
    input wire                           clk_per,
    input wire                           rst_per,
    input wire [    `LROC_CHIP_ID_W-1:0] chip_id,
    input wire                           cfg_enable,
    input wire                           s_cnt_valid,
    input wire [       `LROC_BCNT_W-1:0] s_cnt_bcnt,
    input wire                           m_blk_valid,
    input wire [      `LROC_BLOCK_W-1:0] m_blk_data,
    input wire                           m_blk_ready,
    input wire                           ext_count,
    // the readout bit is read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                    2:0] status,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                           add,
    input wire                           swap,
    input wire                           first_start,
    input wire                           extend,
    // bits above the reduced bank are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       `LROC_BCNT_W-1:0] add_bcnt,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`LROC_MATRIX_HITS_W-1:0] add_hits,
    input wire                           acc_bank,
    input wire [                    1:0] sweep_busy,
    input wire                           reader_ce,
    input wire                           acc_read,
    input wire                           acc_write,
    input wire [                    1:0] ram_ce,
    input wire [                    1:0] ram_we,
    input wire [                 AW-1:0] ram_addr_0,
    input wire [                 AW-1:0] ram_addr_1,
    input wire [  `LROC_LUMI_WORD_W-1:0] ram_wdata_0,
    input wire [  `LROC_LUMI_WORD_W-1:0] ram_wdata_1,
    input wire [  `LROC_LUMI_WORD_W-1:0] ram_rdata_0,
    input wire [  `LROC_LUMI_WORD_W-1:0] ram_rdata_1
`ifdef FORMAL
    ,
    input wire [                    1:0] fifo_level,
    input wire                           fifo_wr,
    input wire                           fifo_rd,
    input wire                           enabled,
    input wire                           counting,
    input wire                           waiting,
    input wire                           reader_busy,
    input wire [       `LROC_BCNT_W-1:0] high,
    input wire [                 AW-1:0] sweep_addr_0,
    input wire [                 AW-1:0] sweep_addr_1,
    input wire [  `LROC_LUMI_WORD_W-1:0] mem_0         [0:(1<<AW)-1],
    input wire [  `LROC_LUMI_WORD_W-1:0] mem_1         [0:(1<<AW)-1],
    input wire [                 AW-1:0] read_word,
    input wire [                 AW-1:0] read_pending_word,
    input wire                           read_pending,
    input wire                           read_all,
    input wire [      `LROC_BLOCK_W-1:0] read_header,
    input wire [                 AW-1:0] read_last,
    input wire                           header_due,
    input wire [        `LROC_BLOCK_W:0] fifo_mem      [0:1]
`endif
);

  localparam HITS_W = `LROC_MATRIX_HITS_W;
  localparam BCNT_W = `LROC_BCNT_W;
  localparam BIN_W = `LROC_LUMI_BIN_W;
  localparam WORD_W = `LROC_LUMI_WORD_W;
  localparam INDEX_W = `LROC_LUMI_AW;
  localparam BINS_W = `LROC_LH_BINS_W;
  localparam BIN_INDEX_W = AW + 1;
  localparam BINS = 2 << AW;
  localparam [BIN_W-1:0] BIN_MAX = {BIN_W{1'b1}};
  localparam [BIN_W-1:0] BIN_ZERO = {BIN_W{1'b0}};
  localparam LEN_W = BCNT_W + 1;
  localparam [LEN_W-1:0] LEN_ONE = 1;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};

  function automatic [BIN_W-1:0] bin_add(input [BIN_W-1:0] bin, input [HITS_W-1:0] hits);
    reg [BIN_W:0] sum;
    sum = {1'b0, bin} + {{(BIN_W + 1 - HITS_W) {1'b0}}, hits};
    bin_add = sum[BIN_W] ? BIN_MAX : sum[BIN_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Check enable
  // ---------------------------------------------------------------------------
  // Registers start at random values, so the checks start one cycle after the
  // first reset. The flags take an initial value so that they are clear
  // before the first edge.
  /* verilator lint_off PROCASSINIT */
  reg reset_seen = 1'b0;
  reg reset_done = 1'b0;
  /* verilator lint_on PROCASSINIT */
  reg  reset_reg;
  wire check_off;

  always @(posedge clk_per) begin
    if (rst_per) reset_seen <= 1'b1;
    reset_done <= reset_seen;
    reset_reg  <= rst_per;
  end

  assign check_off = rst_per | ~reset_done;

  // ---------------------------------------------------------------------------
  // Count spacing and block handshake
  // ---------------------------------------------------------------------------
  // The accumulation reads two cycles after a count and writes back three
  // cycles later, so counts must be four or more cycles apart.
  reg  [ 2:0] cnt_recent_reg;
  reg         blk_hold_reg;
  reg  [63:0] blk_data_reg;
  wire        spacing_ok;
  wire        blk_hold_ok;
  wire        blk_reset_ok;

  always @(posedge clk_per) begin
    if (rst_per) begin
      cnt_recent_reg <= 3'd0;
      blk_hold_reg   <= 1'b0;
    end else begin
      cnt_recent_reg <= {cnt_recent_reg[1:0], s_cnt_valid};
      blk_hold_reg   <= m_blk_valid & ~m_blk_ready;
    end
    blk_data_reg <= m_blk_data;
  end

  assign spacing_ok   = !(s_cnt_valid && (cnt_recent_reg != 3'd0));
  assign blk_hold_ok  = !blk_hold_reg || (m_blk_valid && (m_blk_data == blk_data_reg));
  assign blk_reset_ok = !reset_reg || !m_blk_valid;

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  wire [    AW-1:0] ram_addr  [0:1];
  wire [WORD_W-1:0] ram_wdata [0:1];
  wire [WORD_W-1:0] ram_rdata [0:1];

  assign ram_addr[0]  = ram_addr_0;
  assign ram_addr[1]  = ram_addr_1;
  assign ram_wdata[0] = ram_wdata_0;
  assign ram_wdata[1] = ram_wdata_1;
  assign ram_rdata[0] = ram_rdata_0;
  assign ram_rdata[1] = ram_rdata_1;

  // ---------------------------------------------------------------------------
  // Accumulation record
  // ---------------------------------------------------------------------------
  // One count is in flight at a time. Stage 0 is the read, one cycle after
  // the decision, in the bank that accumulates after it. Stage 1 takes the
  // read data and stage 3 writes back.
  reg  [            3:0] rmw_stage_reg;
  reg  [         AW-1:0] rmw_word_reg;
  reg                    rmw_odd_reg;
  reg  [     HITS_W-1:0] rmw_hits_reg;
  reg                    rmw_bank_reg;
  reg  [      BIN_W-1:0] rmw_even_reg;
  reg  [      BIN_W-1:0] rmw_odd_bin_reg;
  wire                   rmw_bank;
  wire [            1:0] rmw_use;
  wire [     WORD_W-1:0] rmw_expect;
  wire [        BIN_W:0] rmw_sum;
  wire                   rmw_clip;
  wire [BIN_INDEX_W-1:0] rmw_bin;

  assign rmw_bank = rmw_stage_reg[0] ? acc_bank : rmw_bank_reg;
  assign rmw_use[0] = (rmw_stage_reg != 4'd0) && (rmw_bank == 1'b0);
  assign rmw_use[1] = (rmw_stage_reg != 4'd0) && (rmw_bank == 1'b1);
  assign rmw_expect = rmw_odd_reg ?
      {1'b0, rmw_even_reg, bin_add(rmw_odd_bin_reg, rmw_hits_reg)} :
      {1'b0, bin_add(rmw_even_reg, rmw_hits_reg), rmw_odd_bin_reg};
  assign rmw_sum = {1'b0, rmw_odd_reg ? rmw_odd_bin_reg : rmw_even_reg} +
      {{(BIN_W + 1 - HITS_W) {1'b0}}, rmw_hits_reg};
  assign rmw_clip = rmw_stage_reg[3] && rmw_sum[BIN_W];
  assign rmw_bin = {rmw_word_reg, rmw_odd_reg};

  always @(posedge clk_per) begin
    if (rst_per) begin
      rmw_stage_reg <= 4'd0;
    end else begin
      rmw_stage_reg <= {rmw_stage_reg[2:0], add};
    end
    if (add) begin
      rmw_word_reg <= add_bcnt[AW:1];
      rmw_odd_reg  <= add_bcnt[0];
      rmw_hits_reg <= add_hits;
    end
    if (rmw_stage_reg[0]) rmw_bank_reg <= acc_bank;
    if (rmw_stage_reg[1]) begin
      rmw_even_reg    <= ram_rdata[rmw_bank][`LROC_LUMI_BIN_EVEN];
      rmw_odd_bin_reg <= ram_rdata[rmw_bank][`LROC_LUMI_BIN_ODD];
    end
  end

  // ---------------------------------------------------------------------------
  // Port use
  // ---------------------------------------------------------------------------
  // A read that is not the accumulation's is the readout's, and a write that
  // is not the accumulation's write-back is a sweep or a readout clear.
  wire [   1:0] read_use;
  wire [   1:0] rmw_read;
  wire [   1:0] rmw_write;
  wire [   1:0] other_read;
  wire [   1:0] other_write;
  reg  [   1:0] other_read_reg;
  reg  [AW-1:0] other_addr_reg [0:1];
  wire          bank_one_ok;
  wire          rmw_read_ok;
  wire          rmw_write_ok;
  wire          clear_zero_ok;
  wire          read_clear_ok;
  wire          port_owner_ok;
  wire          rmw_count_ok;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [0:0] ID = bank;
      assign read_use[bank]    = reader_ce & (acc_bank != ID);
      assign rmw_read[bank]    = rmw_stage_reg[0] & (rmw_bank == ID);
      assign rmw_write[bank]   = rmw_stage_reg[3] & (rmw_bank == ID);
      assign other_read[bank]  = ram_ce[bank] & ~ram_we[bank] & ~rmw_read[bank];
      assign other_write[bank] = ram_ce[bank] & ram_we[bank] & ~rmw_write[bank];

      always @(posedge clk_per) begin
        if (rst_per) other_read_reg[bank] <= 1'b0;
        else other_read_reg[bank] <= other_read[bank];
        other_addr_reg[bank] <= ram_addr[bank];
      end
    end
  endgenerate

  // each bank has one user at a time: sweep, accumulation or readout
  assign bank_one_ok =
      ({1'b0, sweep_busy[0]} + {1'b0, rmw_use[0]} + {1'b0, read_use[0]} <= 2'd1) &&
      ({1'b0, sweep_busy[1]} + {1'b0, rmw_use[1]} + {1'b0, read_use[1]} <= 2'd1);
  // the accumulation reads and writes back only for a count that is added
  assign rmw_count_ok = (acc_read == rmw_stage_reg[0]) && (acc_write == rmw_stage_reg[3]);
  assign rmw_read_ok = !rmw_stage_reg[0] ||
      (ram_ce[rmw_bank] && !ram_we[rmw_bank] && (ram_addr[rmw_bank] == rmw_word_reg));
  assign rmw_write_ok = !rmw_stage_reg[3] ||
      (ram_ce[rmw_bank] && ram_we[rmw_bank] && (ram_addr[rmw_bank] == rmw_word_reg) &&
       (ram_wdata[rmw_bank] == rmw_expect));
  assign clear_zero_ok = (!other_write[0] || (ram_wdata[0] == {WORD_W{1'b0}})) &&
      (!other_write[1] || (ram_wdata[1] == {WORD_W{1'b0}}));
  assign read_clear_ok =
      (!other_read_reg[0] || (other_write[0] && (ram_addr[0] == other_addr_reg[0]))) &&
      (!other_read_reg[1] || (other_write[1] && (ram_addr[1] == other_addr_reg[1])));
  assign port_owner_ok =
      (!ram_ce[0] || sweep_busy[0] || rmw_read[0] || rmw_write[0] || read_use[0]) &&
      (!ram_ce[1] || sweep_busy[1] || rmw_read[1] || rmw_write[1] || read_use[1]);

  // ---------------------------------------------------------------------------
  // Block sequence
  // ---------------------------------------------------------------------------
  // A header announces B bins, and data blocks of words 0 to (B - 1) / 2
  // follow in order before the next header.
  wire [        7:0] blk_type;
  wire               blk_take;
  wire               head_take;
  wire               data_take;
  wire [INDEX_W-1:0] blk_word;
  wire [ BINS_W-1:0] head_bins;
  wire [INDEX_W-1:0] head_last;
  wire [  BIN_W-1:0] blk_even;
  wire [  BIN_W-1:0] blk_odd;
  reg                seq_open_reg;
  reg  [INDEX_W-1:0] seq_next_reg;
  reg  [INDEX_W-1:0] seq_last_reg;
  reg  [ BINS_W-1:0] seq_bins_reg;
  wire               blk_form_ok;
  wire               seq_ok;
  wire               range_ok;
  wire [ BINS_W-1:0] even_index;
  wire [ BINS_W-1:0] odd_index;

  assign blk_type  = m_blk_data[63:56];
  assign blk_take  = m_blk_valid & m_blk_ready;
  assign head_take = blk_take & (blk_type == `LROC_BT_LUMI_HEADER);
  assign data_take = blk_take & (blk_type == `LROC_BT_LUMI_DATA);
  assign blk_word  = m_blk_data[`LROC_LD_WORD];
  assign head_bins = m_blk_data[`LROC_LH_BINS];
  assign head_last = head_bins[BINS_W-1:1] - {{(INDEX_W - 1) {1'b0}}, ~head_bins[0]};
  assign blk_even  = m_blk_data[`LROC_LD_BIN_EVEN];
  assign blk_odd   = m_blk_data[`LROC_LD_BIN_ODD];
  assign even_index = {blk_word, 1'b0};
  assign odd_index = {blk_word, 1'b1};

  assign blk_form_ok = !m_blk_valid ||
      ((blk_type == `LROC_BT_LUMI_HEADER) && (m_blk_data[`LROC_LH_ID] == chip_id) &&
       (head_bins != {BINS_W{1'b0}}) && (head_bins <= BINS)) ||
      ((blk_type == `LROC_BT_LUMI_DATA) && (m_blk_data[`LROC_LD_ID] == chip_id) &&
       (m_blk_data[51] == 1'b0) && (m_blk_data[39:38] == 2'd0));
  assign seq_ok = (!head_take || !seq_open_reg) &&
      (!data_take || (seq_open_reg && (blk_word == seq_next_reg)));

  always @(posedge clk_per) begin
    if (rst_per) begin
      seq_open_reg <= 1'b0;
      seq_next_reg <= {INDEX_W{1'b0}};
      seq_last_reg <= {INDEX_W{1'b0}};
      seq_bins_reg <= {BINS_W{1'b0}};
    end else if (head_take) begin
      seq_open_reg <= 1'b1;
      seq_next_reg <= {INDEX_W{1'b0}};
      seq_last_reg <= head_last;
      seq_bins_reg <= head_bins;
    end else if (data_take) begin
      if (blk_word == seq_last_reg) seq_open_reg <= 1'b0;
      seq_next_reg <= seq_next_reg + {{(INDEX_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Bin model
  // ---------------------------------------------------------------------------
  // The model follows the bins of both banks: a sweep or readout write clears
  // a bin and makes it known, and a write-back adds the count. The readout
  // takes a bin's value when it reads its word, and the data block must carry
  // it. A nibble starts in a bank whose bins are all known and zero. The
  // proof follows one freely chosen bin, the simulators every bin.
  wire start_bank;
  wire nibble_start;
  wire acc_model_ok;
  wire value_ok;
  wire start_zero_ok;
  wire read_known_ok;

  assign nibble_start = first_start | swap;
  assign start_bank   = swap ? ~acc_bank : acc_bank;

`ifdef FORMAL
  // The tracked bin takes no reset and holds its free initial value.
  reg  [BIN_INDEX_W-1:0] track;
  reg  [      BIN_W-1:0] model_reg     [0:1];
  reg  [            1:0] known_reg;
  reg  [      BIN_W-1:0] out_value_reg;
  reg                    out_known_reg;
  wire [      BIN_W-1:0] wdata_bin     [0:1];
  wire [      BIN_W-1:0] rmw_written;
  wire [      BIN_W-1:0] blk_bin;

  assign wdata_bin[0] = track[0] ? ram_wdata[0][`LROC_LUMI_BIN_ODD] :
                                   ram_wdata[0][`LROC_LUMI_BIN_EVEN];
  assign wdata_bin[1] = track[0] ? ram_wdata[1][`LROC_LUMI_BIN_ODD] :
                                   ram_wdata[1][`LROC_LUMI_BIN_EVEN];
  assign rmw_written = wdata_bin[rmw_bank];
  assign blk_bin = track[0] ? blk_odd : blk_even;

  assign acc_model_ok = !(rmw_stage_reg[3] && (rmw_bin == track)) ||
      (known_reg[rmw_bank] && (rmw_written == bin_add(model_reg[rmw_bank], rmw_hits_reg)));
  assign value_ok = !(data_take && (blk_word == {{(INDEX_W - AW) {1'b0}}, track[AW:1]})) ||
      (out_known_reg && (blk_bin == out_value_reg));
  assign start_zero_ok = !nibble_start ||
      (known_reg[start_bank] && (model_reg[start_bank] == BIN_ZERO));
  assign range_ok = !(data_take && (blk_word == {{(INDEX_W - AW) {1'b0}}, track[AW:1]}) &&
                      ({{(BINS_W - BIN_INDEX_W) {1'b0}}, track} >= seq_bins_reg)) ||
      (blk_bin == BIN_ZERO);
  assign read_known_ok = (!(other_read[0] && (ram_addr[0] == track[AW:1])) || known_reg[0]) &&
      (!(other_read[1] && (ram_addr[1] == track[AW:1])) || known_reg[1]);

  always @(posedge clk_per) begin
    track <= track;
    if (rst_per) begin
      known_reg     <= 2'b00;
      out_known_reg <= 1'b0;
    end else begin
      if (other_write[0] && (ram_addr[0] == track[AW:1])) begin
        model_reg[0] <= wdata_bin[0];
        known_reg[0] <= 1'b1;
      end
      if (other_write[1] && (ram_addr[1] == track[AW:1])) begin
        model_reg[1] <= wdata_bin[1];
        known_reg[1] <= 1'b1;
      end
      if (rmw_stage_reg[3] && (rmw_bin == track)) begin
        model_reg[rmw_bank] <= bin_add(model_reg[rmw_bank], rmw_hits_reg);
      end
      if (other_read[0] && (ram_addr[0] == track[AW:1])) begin
        out_value_reg <= model_reg[0];
        out_known_reg <= known_reg[0];
      end
      if (other_read[1] && (ram_addr[1] == track[AW:1])) begin
        out_value_reg <= model_reg[1];
        out_known_reg <= known_reg[1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers of the bin proof
  // ---------------------------------------------------------------------------
  // The tracked bin matches the bank while known. A bank being swept is zero
  // below the sweep address. The readout bank is zero when idle, and while it
  // is read out above the header's bin count and in every word already read
  // and cleared. The accumulating bank is zero above the highest bunch count
  // of the nibble, and wholly zero while the first nibble waits. A block of
  // the tracked word in the block FIFO carries the value taken at its read.
  localparam ENTRY_W = `LROC_BLOCK_W + 1;

  wire [     AW-1:0] track_word;
  wire [  BIN_W-1:0] mem_bin         [0:1];
  wire [  BIN_W-1:0] rdata_bin;
  wire [ BINS_W-1:0] read_bins;
  wire               read_done;
  wire               read_zero;
  wire               read_bank;
  wire               fifo_valid      [0:1];
  wire [  BIN_W-1:0] fifo_bin        [0:1];
  wire               fifo_ok         [0:1];
  wire               h_mem_ok;
  wire               h_sweep_ok;
  wire               h_read_ok;
  wire               h_acc_ok;
  wire               h_out_ok;
  wire               h_head_ok;
  wire               h_seq_ok;
  wire [ENTRY_W-1:0] entry_0;
  wire [ENTRY_W-1:0] entry_1;
  wire               entry_data_0;
  wire               entry_data_1;
  wire               entry_head_0;
  wire               entry_head_1;
  wire               head_wait;
  wire [     AW-1:0] first_word;
  wire [     AW-1:0] word_after_0;
  wire [     AW-1:0] word_after_1;
  wire [     AW-1:0] word_after_pend;
  wire               entry_ok_0;
  wire               entry_ok_1;

  assign track_word = track[AW:1];
  assign mem_bin[0] = track[0] ? mem_0[track_word][`LROC_LUMI_BIN_ODD] :
                                 mem_0[track_word][`LROC_LUMI_BIN_EVEN];
  assign mem_bin[1] = track[0] ? mem_1[track_word][`LROC_LUMI_BIN_ODD] :
                                 mem_1[track_word][`LROC_LUMI_BIN_EVEN];
  assign read_bank = ~acc_bank;
  assign rdata_bin = track[0] ? ram_rdata[read_bank][`LROC_LUMI_BIN_ODD] :
                                ram_rdata[read_bank][`LROC_LUMI_BIN_EVEN];
  assign read_bins = read_header[`LROC_LH_BINS];
  assign read_done = (track_word <= read_last) && (read_all || (track_word < read_word));
  assign read_zero = ({{(BINS_W - BIN_INDEX_W) {1'b0}}, track} >= read_bins) ||
      (read_done && !(read_pending && (read_pending_word == track_word)));

  assign fifo_valid[0] = (fifo_level == 2'd2) || ((fifo_level == 2'd1) && !fifo_rd);
  assign fifo_valid[1] = (fifo_level == 2'd2) || ((fifo_level == 2'd1) && fifo_rd);
  assign fifo_bin[0] = track[0] ? fifo_mem[0][`LROC_LD_BIN_ODD] : fifo_mem[0][`LROC_LD_BIN_EVEN];
  assign fifo_bin[1] = track[0] ? fifo_mem[1][`LROC_LD_BIN_ODD] : fifo_mem[1][`LROC_LD_BIN_EVEN];
  assign fifo_ok[0] = !(fifo_valid[0] && (fifo_mem[0][63:56] == `LROC_BT_LUMI_DATA) &&
                        (fifo_mem[0][`LROC_LD_WORD] == {{(INDEX_W - AW) {1'b0}}, track_word})) ||
      (out_known_reg && (fifo_bin[0] == out_value_reg));
  assign fifo_ok[1] = !(fifo_valid[1] && (fifo_mem[1][63:56] == `LROC_BT_LUMI_DATA) &&
                        (fifo_mem[1][`LROC_LD_WORD] == {{(INDEX_W - AW) {1'b0}}, track_word})) ||
      (out_known_reg && (fifo_bin[1] == out_value_reg));

  assign h_mem_ok = (!known_reg[0] || (mem_bin[0] == model_reg[0])) &&
      (!known_reg[1] || (mem_bin[1] == model_reg[1]));
  assign h_sweep_ok =
      (!sweep_busy[0] || (track_word >= sweep_addr_0) ||
       (known_reg[0] && (model_reg[0] == BIN_ZERO))) &&
      (!sweep_busy[1] || (track_word >= sweep_addr_1) ||
       (known_reg[1] && (model_reg[1] == BIN_ZERO)));
  assign h_read_ok = sweep_busy[read_bank] || (known_reg[read_bank] &&
      ((reader_busy && !read_zero) || (model_reg[read_bank] == BIN_ZERO)));
  assign h_acc_ok =
      (!counting || (known_reg[acc_bank] &&
                     (({{(BCNT_W - BIN_INDEX_W) {1'b0}}, track} <= high) ||
                      (model_reg[acc_bank] == BIN_ZERO)))) &&
      (!waiting || sweep_busy[acc_bank] ||
       (known_reg[acc_bank] && (model_reg[acc_bank] == BIN_ZERO)));
  assign h_out_ok = fifo_ok[0] && fifo_ok[1] &&
      (!(read_pending && (read_pending_word == track_word)) ||
       (out_known_reg && (rdata_bin == out_value_reg))) &&
      (!(reader_busy && out_known_reg && read_done &&
         ({{(BINS_W - BIN_INDEX_W) {1'b0}}, track} >= read_bins)) ||
       (out_value_reg == BIN_ZERO)) &&
      (!seq_open_reg || (reader_busy && (seq_bins_reg == read_bins)));
  // Blocks still to be handed over, oldest first: the header when it is
  // due, the FIFO entries and the data of a read in flight. Their words
  // follow on from the next word that the checker expects.
  assign entry_0 = fifo_mem[fifo_rd];
  assign entry_1 = fifo_mem[~fifo_rd];
  assign entry_head_0 = (fifo_level != 2'd0) && (entry_0[63:56] == `LROC_BT_LUMI_HEADER);
  assign entry_head_1 = (fifo_level == 2'd2) && (entry_1[63:56] == `LROC_BT_LUMI_HEADER);
  assign entry_data_0 = (fifo_level != 2'd0) && (entry_0[63:56] == `LROC_BT_LUMI_DATA);
  assign entry_data_1 = (fifo_level == 2'd2) && (entry_1[63:56] == `LROC_BT_LUMI_DATA);
  assign head_wait = header_due || entry_head_0;
  assign first_word = head_wait ? {AW{1'b0}} : seq_next_reg[AW-1:0];
  assign word_after_0 = first_word + {{(AW - 1) {1'b0}}, entry_data_0};
  assign word_after_1 = word_after_0 + {{(AW - 1) {1'b0}}, entry_data_1};
  assign word_after_pend = word_after_1 + {{(AW - 1) {1'b0}}, read_pending};
  assign entry_ok_0 = (fifo_level == 2'd0) || entry_head_0 && (entry_0 == {1'b0, read_header}) ||
      entry_data_0 && (entry_0[`LROC_LD_ID] == chip_id) && (entry_0[51] == 1'b0) &&
      (entry_0[39:38] == 2'd0) &&
      ((entry_0[`LROC_LD_WORD] == {{(INDEX_W - AW) {1'b0}}, first_word}) &&
       (entry_0[ENTRY_W-1] == (first_word == read_last)));
  assign entry_ok_1 = (fifo_level != 2'd2) || entry_data_1 &&
      (entry_1[`LROC_LD_ID] == chip_id) && (entry_1[51] == 1'b0) && (entry_1[39:38] == 2'd0) &&
      ((entry_1[`LROC_LD_WORD] == {{(INDEX_W - AW) {1'b0}}, word_after_0}) &&
       (entry_1[ENTRY_W-1] == (word_after_0 == read_last)));
  assign h_seq_ok = reader_busy ?
      (!entry_head_1 && (!entry_head_0 || !entry_0[ENTRY_W-1]) &&
       (!header_due || ((fifo_level == 2'd0) && !read_pending && (read_word == {AW{1'b0}}) &&
                        !read_all)) &&
       (seq_open_reg == !head_wait) &&
       (!seq_open_reg || (seq_last_reg == {{(INDEX_W - AW) {1'b0}}, read_last})) &&
       (seq_next_reg == {{(INDEX_W - AW) {1'b0}}, seq_next_reg[AW-1:0]}) &&
       entry_ok_0 && entry_ok_1 &&
       (!read_pending || (read_pending_word == word_after_1)) &&
       (first_word <= read_last) &&
       (read_all ? ((entry_data_0 || entry_data_1 || read_pending) &&
                    (word_after_pend - 1'b1 == read_last)) :
                   ((read_word == word_after_pend) && (read_word <= read_last) &&
                    !(entry_data_0 && entry_0[ENTRY_W-1]) &&
                    !(entry_data_1 && entry_1[ENTRY_W-1]) &&
                    !(read_pending && (read_pending_word == read_last))))) :
      ((fifo_level == 2'd0) && !read_pending && !header_due && !seq_open_reg);
  assign h_head_ok = (high < BINS) && (!reader_busy ||
      ((read_bins != {BINS_W{1'b0}}) && (read_bins <= BINS) &&
       (read_header[63:56] == `LROC_BT_LUMI_HEADER) &&
       (read_header[`LROC_LH_ID] == chip_id) &&
       ({{(BINS_W - AW) {1'b0}}, read_last} == ((read_bins - 1'b1) >> 1))));
`else
  bit [BIN_W-1:0] model     [2][BINS];
  bit             known     [2][BINS];
  bit [BIN_W-1:0] out_value [BINS];
  bit             out_known [BINS];
  bit             start_bad;
  /* verilator lint_off UNUSEDSIGNAL */
  int             rmw_index;
  /* verilator lint_on UNUSEDSIGNAL */
  int             even_at   [2];

  assign rmw_index  = int'(rmw_bin);
  assign even_at[0] = 2 * int'(ram_addr[0]);
  assign even_at[1] = 2 * int'(ram_addr[1]);

  // The start check walks the new bank once per nibble and is reported in
  // the next cycle.
  always @(posedge clk_per) begin
    if (rst_per) begin
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < BINS; i++) begin
          model[b][i] <= BIN_ZERO;
          known[b][i] <= 1'b0;
        end
      end
      for (int i = 0; i < BINS; i++) out_known[i] <= 1'b0;
      start_bad <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (other_read[b]) begin
          out_value[even_at[b]]   <= model[b][even_at[b]];
          out_value[even_at[b]+1] <= model[b][even_at[b]+1];
          out_known[even_at[b]]   <= known[b][even_at[b]];
          out_known[even_at[b]+1] <= known[b][even_at[b]+1];
        end
        if (other_write[b]) begin
          model[b][even_at[b]]   <= ram_wdata[b][`LROC_LUMI_BIN_EVEN];
          model[b][even_at[b]+1] <= ram_wdata[b][`LROC_LUMI_BIN_ODD];
          known[b][even_at[b]]   <= 1'b1;
          known[b][even_at[b]+1] <= 1'b1;
        end
      end
      if (rmw_stage_reg[3]) begin
        model[rmw_bank][rmw_index] <= bin_add(model[rmw_bank][rmw_index], rmw_hits_reg);
      end
      start_bad <= 1'b0;
      if (nibble_start) begin
        for (int i = 0; i < BINS; i++) begin
          if (!known[start_bank][i] || (model[start_bank][i] != BIN_ZERO)) start_bad <= 1'b1;
        end
      end
    end
  end

  assign acc_model_ok = !rmw_stage_reg[3] ||
      (known[rmw_bank][rmw_index] &&
       ((rmw_odd_reg ? ram_wdata[rmw_bank][`LROC_LUMI_BIN_ODD] :
                       ram_wdata[rmw_bank][`LROC_LUMI_BIN_EVEN]) ==
        bin_add(model[rmw_bank][rmw_index], rmw_hits_reg)));
  assign value_ok = !data_take || (int'(blk_word) >= (BINS >> 1)) ||
      (out_known[2*int'(blk_word)] && out_known[2*int'(blk_word)+1] &&
       (blk_even == out_value[2*int'(blk_word)]) && (blk_odd == out_value[2*int'(blk_word)+1]));
  assign start_zero_ok = !start_bad;
  assign range_ok = !data_take ||
      (((even_index < seq_bins_reg) || (blk_even == BIN_ZERO)) &&
       ((odd_index < seq_bins_reg) || (blk_odd == BIN_ZERO)));
  assign read_known_ok =
      (!other_read[0] || (known[0][even_at[0]] && known[0][even_at[0]+1])) &&
      (!other_read[1] || (known[1][even_at[1]] && known[1][even_at[1]+1]));
`endif

  // ---------------------------------------------------------------------------
  // Formal properties
  // ---------------------------------------------------------------------------
  // Bunch counts stay inside the reduced bank, and counts keep the spacing
  // that the pipeline needs.
`ifdef FORMAL
  // The chip ID is taken as constant, since it changes only in a periphery
  // reset, which empties the readout.
  reg [`LROC_CHIP_ID_W-1:0] chip_id_reg;

  always @(posedge clk_per) chip_id_reg <= chip_id;

  always @* begin
    assume (chip_id == chip_id_reg);
    assume (spacing_ok);
    assume (!s_cnt_valid || (s_cnt_bcnt < BINS));
    assume (track < BINS);
    if (!check_off) begin
      f_lumi_blk_hold : assert (blk_hold_ok);
      f_lumi_state : assert (!(counting && waiting) && (!(counting || waiting) || enabled) &&
                             (!counting || !sweep_busy[acc_bank]) &&
                             (!reader_busy || !sweep_busy[~acc_bank]));
      f_lumi_h_mem : assert (h_mem_ok);
      f_lumi_h_sweep : assert (h_sweep_ok);
      f_lumi_h_read : assert (h_read_ok);
      f_lumi_h_acc : assert (h_acc_ok);
      f_lumi_h_out : assert (h_out_ok);
      f_lumi_h_head : assert (h_head_ok);
      f_lumi_h_seq : assert (h_seq_ok);
      f_lumi_fifo : assert ((fifo_level <= 2'd2) && ((fifo_level == 2'd1) == (fifo_wr != fifo_rd)));
      f_lumi_blk_form : assert (blk_form_ok);
      f_lumi_seq : assert (seq_ok);
      f_lumi_range : assert (range_ok);
      f_lumi_bank_one : assert (bank_one_ok);
      f_lumi_port_owner : assert (port_owner_ok);
      f_lumi_rmw_count : assert (rmw_count_ok);
      f_lumi_rmw_read : assert (rmw_read_ok);
      f_lumi_rmw_write : assert (rmw_write_ok);
      f_lumi_clear_zero : assert (clear_zero_ok);
      f_lumi_read_clear : assert (read_clear_ok);
      f_lumi_acc_model : assert (acc_model_ok);
      f_lumi_value : assert (value_ok);
      f_lumi_start_zero : assert (start_zero_ok);
      f_lumi_read_known : assert (read_known_ok);
    end
  end

  always @(posedge clk_per) begin
    if (reset_done) begin
      f_lumi_blk_reset : assert (blk_reset_ok);
    end
  end
`else
  a_lumi_cnt_spacing :
  assert property (@(posedge clk_per) disable iff (check_off) spacing_ok)
  else $error("counts less than four cycles apart");

  a_lumi_blk_hold :
  assert property (@(posedge clk_per) disable iff (check_off) blk_hold_ok)
  else $error("luminosity block withdrawn or changed before it was taken");

  a_lumi_blk_reset :
  assert property (@(posedge clk_per) disable iff (!reset_done) blk_reset_ok)
  else $error("luminosity block offered after a periphery reset");

  a_lumi_blk_form :
  assert property (@(posedge clk_per) disable iff (check_off) blk_form_ok)
  else $error("luminosity block of an unknown type or with a nonzero spare field");

  a_lumi_seq :
  assert property (@(posedge clk_per) disable iff (check_off) seq_ok)
  else $error("data block out of order, repeated or missing, or header before the last word");

  a_lumi_range :
  assert property (@(posedge clk_per) disable iff (check_off) range_ok)
  else $error("bin above the header's count is not zero");

  a_lumi_bank_one :
  assert property (@(posedge clk_per) disable iff (check_off) bank_one_ok)
  else $error("sweep, accumulation and readout meet on one bank");

  a_lumi_port_owner :
  assert property (@(posedge clk_per) disable iff (check_off) port_owner_ok)
  else $error("bank access by no user");

  a_lumi_rmw_count :
  assert property (@(posedge clk_per) disable iff (check_off) rmw_count_ok)
  else $error("accumulation read or write-back without a count");

  a_lumi_rmw_read :
  assert property (@(posedge clk_per) disable iff (check_off) rmw_read_ok)
  else $error("count's word not read in the accumulating bank");

  a_lumi_rmw_write :
  assert property (@(posedge clk_per) disable iff (check_off) rmw_write_ok)
  else $error("word written back differs from the word read by more than the count");

  a_lumi_clear_zero :
  assert property (@(posedge clk_per) disable iff (check_off) clear_zero_ok)
  else $error("sweep or readout writes a nonzero word");

  a_lumi_read_clear :
  assert property (@(posedge clk_per) disable iff (check_off) read_clear_ok)
  else $error("word read out is not cleared in the next cycle");

  a_lumi_acc_model :
  assert property (@(posedge clk_per) disable iff (check_off) acc_model_ok)
  else $error("count added to a bin other than the model's value");

  a_lumi_value :
  assert property (@(posedge clk_per) disable iff (check_off) value_ok)
  else $error("data block differs from the bins counted in its bank");

  a_lumi_start_zero :
  assert property (@(posedge clk_per) disable iff (check_off) start_zero_ok)
  else $error("nibble starts in a bank that is not all zero");

  a_lumi_read_known :
  assert property (@(posedge clk_per) disable iff (check_off) read_known_ok)
  else $error("readout of a word not cleared since reset");

  // ---------------------------------------------------------------------------
  // Orbit lengths
  // ---------------------------------------------------------------------------
  // Each orbit is measured in counts from one orbit start to the next. The
  // decision on an orbit start comes one cycle after its count.
  reg  [LEN_W-1:0] len_count_reg;
  reg  [LEN_W-1:0] len_last_reg;
  reg  [LEN_W-1:0] len_prev_reg;
  reg  [      1:0] len_known_reg;
  reg              enable_seen_reg;
  wire             enable_edge;
  wire             disable_edge;
  wire [LEN_W-1:0] len_short;

  always @(posedge clk_per) begin
    if (rst_per) begin
      len_count_reg   <= {LEN_W{1'b0}};
      len_known_reg   <= 2'd0;
      enable_seen_reg <= 1'b0;
    end else if (s_cnt_valid) begin
      enable_seen_reg <= cfg_enable;
      if (s_cnt_bcnt == {BCNT_W{1'b0}}) begin
        len_count_reg <= LEN_ONE;
        len_last_reg  <= len_count_reg;
        len_prev_reg  <= len_last_reg;
        len_known_reg <= {len_known_reg[0], 1'b1} & {1'b1, len_count_reg != {LEN_W{1'b0}}};
      end else if (len_count_reg != LEN_MAX) begin
        len_count_reg <= len_count_reg + LEN_ONE;
      end
    end
  end

  assign enable_edge  = s_cnt_valid & cfg_enable & ~enable_seen_reg;
  assign disable_edge = s_cnt_valid & ~cfg_enable & enable_seen_reg;
  assign len_short    = len_prev_reg - len_last_reg;

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_lumi_swap :
  cover property (@(posedge clk_per) disable iff (check_off) swap);
  c_lumi_extension :
  cover property (@(posedge clk_per) disable iff (check_off) ext_count);
  c_lumi_saturation :
  cover property (@(posedge clk_per) disable iff (check_off) rmw_clip);
  c_lumi_enable_readout :
  cover property (@(posedge clk_per) disable iff (check_off) enable_edge && status[1]);
  c_lumi_disable_readout :
  cover property (@(posedge clk_per) disable iff (check_off) disable_edge && status[1]);

  // flag causes, seen in the header handed over
  c_lumi_flag_extended :
  cover property (@(posedge clk_per) disable iff (check_off) head_take && m_blk_data[0]);
  c_lumi_flag_orbit :
  cover property (@(posedge clk_per) disable iff (check_off) head_take && m_blk_data[1]);
  c_lumi_flag_mreset :
  cover property (@(posedge clk_per) disable iff (check_off) head_take && m_blk_data[2]);
  c_lumi_flag_saturated :
  cover property (@(posedge clk_per) disable iff (check_off) head_take && m_blk_data[3]);

  // BCR d crossings before the orbit start that ends or extends a nibble
  c_lumi_bcr_short_1 :
  cover property (@(posedge clk_per) disable iff (check_off)
      (swap || extend) && (len_known_reg == 2'b11) && (len_short == 13'd1));
  c_lumi_bcr_short_2 :
  cover property (@(posedge clk_per) disable iff (check_off)
      (swap || extend) && (len_known_reg == 2'b11) && (len_short == 13'd2));
  c_lumi_bcr_short_3 :
  cover property (@(posedge clk_per) disable iff (check_off)
      (swap || extend) && (len_known_reg == 2'b11) && (len_short == 13'd3));
  c_lumi_bcr_short_4 :
  cover property (@(posedge clk_per) disable iff (check_off)
      (swap || extend) && (len_known_reg == 2'b11) && (len_short == 13'd4));
  c_lumi_bcr_short_5 :
  cover property (@(posedge clk_per) disable iff (check_off)
      (swap || extend) && (len_known_reg == 2'b11) && (len_short == 13'd5));
  c_lumi_bcr_short_6 :
  cover property (@(posedge clk_per) disable iff (check_off)
      (swap || extend) && (len_known_reg == 2'b11) && (len_short == 13'd6));
  c_lumi_bcr_short_7 :
  cover property (@(posedge clk_per) disable iff (check_off)
      (swap || extend) && (len_known_reg == 2'b11) && (len_short == 13'd7));
  c_lumi_bcr_short_8 :
  cover property (@(posedge clk_per) disable iff (check_off)
      (swap || extend) && (len_known_reg == 2'b11) && (len_short == 13'd8));
`endif

endmodule

bind lroc_lumi lroc_lumi_chk #(
    .AW(AW)
) u_lumi_chk (
    .clk_per          (clk_per),
    .rst_per          (rst_per),
    .chip_id          (chip_id),
    .cfg_enable       (cfg_enable),
    .s_cnt_valid      (s_cnt_valid),
    .s_cnt_bcnt       (s_cnt_bcnt),
    .m_blk_valid      (m_blk_valid),
    .m_blk_data       (m_blk_data),
    .m_blk_ready      (m_blk_ready),
    .ext_count        (ext_count),
    .status           (status),
    .add              (add),
    .swap             (swap),
    .first_start      (first_start),
    .extend           (extend),
    .add_bcnt         (in_bcnt_reg),
    .add_hits         (in_hits_reg),
    .acc_bank         (acc_bank_reg),
    .sweep_busy       (sweep_busy),
    .reader_ce        (reader_ce),
    .acc_read         (read_valid_reg),
    .acc_write        (write_valid_reg),
    .ram_ce           ({g_bank[1].ram_ce, g_bank[0].ram_ce}),
    .ram_we           ({g_bank[1].ram_we, g_bank[0].ram_we}),
    .ram_addr_0       (g_bank[0].ram_addr),
    .ram_addr_1       (g_bank[1].ram_addr),
    .ram_wdata_0      (g_bank[0].ram_wdata),
    .ram_wdata_1      (g_bank[1].ram_wdata),
    .ram_rdata_0      (ram_rdata[0]),
    .ram_rdata_1      (ram_rdata[1])
    // the proofs' helpers read the unit's state, RAMs and block FIFO
`ifdef FORMAL
    ,
    .fifo_level       (u_read.u_fifo.level_reg),
    .fifo_wr          (u_read.u_fifo.wr_addr_reg),
    .fifo_rd          (u_read.u_fifo.rd_addr_reg),
    .enabled          (enabled_reg),
    .counting         (counting_reg),
    .waiting          (waiting_reg),
    .reader_busy      (reader_busy),
    .high             (high_reg),
    .sweep_addr_0     (g_bank[0].sweep_addr_reg),
    .sweep_addr_1     (g_bank[1].sweep_addr_reg),
    .mem_0            (g_bank[0].u_ram.g_flops.mem_reg),
    .mem_1            (g_bank[1].u_ram.g_flops.mem_reg),
    .read_word        (u_read.word_reg),
    .read_pending_word(u_read.read_word_reg),
    .read_pending     (u_read.read_pending_reg),
    .read_all         (u_read.issued_all_reg),
    .read_header      (u_read.header_reg),
    .read_last        (u_read.last_word_reg),
    .header_due       (u_read.header_due_reg),
    .fifo_mem         (u_read.u_fifo.u_ram.mem_reg)
`endif
);
