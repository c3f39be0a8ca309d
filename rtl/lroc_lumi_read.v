// =============================================================================
// lroc_lumi_read.v : luminosity bank readout and block output
// =============================================================================
`include "lroc_defs.vh"

module lroc_lumi_read #(
    parameter AW = `LROC_LUMI_AW
) (
    input  wire                          clk_per,
    input  wire                          rst_per,
    input  wire [   `LROC_CHIP_ID_W-1:0] chip_id,
    input  wire                          start,
    input  wire [ `LROC_LH_NIBBLE_W-1:0] start_nibble,
    input  wire [ `LROC_LH_ORBITS_W-1:0] start_orbits,
    input  wire [   `LROC_LH_BINS_W-1:0] start_bins,
    input  wire [     `LROC_LFLAG_W-1:0] start_flags,
    input  wire [                AW-1:0] start_last_word,
    output wire                          ram_ce,
    output wire                          ram_we,
    output wire [                AW-1:0] ram_addr,
    input  wire [2*`LROC_LUMI_BIN_W-1:0] ram_bins,
    output wire                          m_blk_valid,
    output wire [     `LROC_BLOCK_W-1:0] m_blk_data,
    input  wire                          m_blk_ready,
    output wire                          busy
);

  localparam BLOCK_W = `LROC_BLOCK_W;
  localparam BIN_W = `LROC_LUMI_BIN_W;
  localparam WORD_FIELD_W = `LROC_LUMI_AW;
  localparam ID_W = `LROC_CHIP_ID_W;
  // zero between the chip ID (55:52) and the word index (50:40), and below it
  localparam WORD_LSB = 40;
  localparam PAD_HIGH_W = BLOCK_W - 8 - ID_W - WORD_LSB - WORD_FIELD_W;
  localparam PAD_LOW_W = WORD_LSB - 2 * BIN_W;
  // entries carry a last-block flag above the payload
  localparam ENTRY_W = BLOCK_W + 1;
  localparam FIFO_DEPTH = 2;
  localparam FIFO_AW = 1;
  localparam CLAIM_W = FIFO_AW + 2;
  localparam [CLAIM_W-1:0] FIFO_FULL = FIFO_DEPTH;

  // ---------------------------------------------------------------------------
  // Readout state
  // ---------------------------------------------------------------------------
  reg                busy_reg;
  reg                header_due_reg;
  reg                issued_all_reg;
  reg  [     AW-1:0] word_reg;
  reg  [     AW-1:0] last_word_reg;
  reg  [BLOCK_W-1:0] header_reg;
  reg                read_pending_reg;
  reg  [     AW-1:0] read_word_reg;
  reg                read_last_reg;

  wire               fifo_s_valid;
  wire [ENTRY_W-1:0] fifo_s_data;
  wire               fifo_s_ready;
  wire               fifo_m_valid;
  wire [ENTRY_W-1:0] fifo_m_data;
  wire [  FIFO_AW:0] fifo_level;
  wire               header_push;
  wire               read_issue;
  wire               last_sent;
  wire [CLAIM_W-1:0] claimed;

  // A read is issued only while its data will find a free entry one cycle
  // later, counting the header and a read still in flight.
  assign claimed = {1'b0, fifo_level} + {{(CLAIM_W - 1) {1'b0}}, header_due_reg} +
                   {{(CLAIM_W - 1) {1'b0}}, read_pending_reg};
  assign header_push = busy_reg & header_due_reg & fifo_s_ready;
  assign read_issue = busy_reg & ~issued_all_reg & ~read_pending_reg & (claimed < FIFO_FULL);
  assign last_sent = fifo_m_valid & m_blk_ready & fifo_m_data[BLOCK_W];

  always @(posedge clk_per) begin
    if (rst_per) begin
      busy_reg         <= 1'b0;
      header_due_reg   <= 1'b0;
      issued_all_reg   <= 1'b0;
      word_reg         <= {AW{1'b0}};
      last_word_reg    <= {AW{1'b0}};
      header_reg       <= {BLOCK_W{1'b0}};
      read_pending_reg <= 1'b0;
      read_word_reg    <= {AW{1'b0}};
      read_last_reg    <= 1'b0;
    end else begin
      if (start) begin
        busy_reg <= 1'b1;
        header_due_reg <= 1'b1;
        issued_all_reg <= 1'b0;
        word_reg <= {AW{1'b0}};
        last_word_reg <= start_last_word;
        header_reg <= {
          `LROC_BT_LUMI_HEADER, start_nibble, start_orbits, start_bins, chip_id, start_flags
        };
      end else begin
        if (last_sent) busy_reg <= 1'b0;
        if (header_push) header_due_reg <= 1'b0;
        if (read_issue) begin
          word_reg <= word_reg + {{(AW - 1) {1'b0}}, 1'b1};
          if (word_reg == last_word_reg) issued_all_reg <= 1'b1;
        end
      end

      read_pending_reg <= read_issue;
      if (read_issue) begin
        read_word_reg <= word_reg;
        read_last_reg <= (word_reg == last_word_reg);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank port
  // ---------------------------------------------------------------------------
  // The word read in one cycle is cleared in the next, while its data is
  // taken into the block FIFO.
  assign ram_ce   = read_issue | read_pending_reg;
  assign ram_we   = read_pending_reg;
  assign ram_addr = read_pending_reg ? read_word_reg : word_reg;

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------
  wire [WORD_FIELD_W-1:0] word_field;
  wire [     BLOCK_W-1:0] data_block;

  assign word_field = {{(WORD_FIELD_W - AW) {1'b0}}, read_word_reg};
  assign data_block = {
    `LROC_BT_LUMI_DATA, chip_id, {PAD_HIGH_W{1'b0}}, word_field, {PAD_LOW_W{1'b0}}, ram_bins
  };

  assign fifo_s_valid = header_push | read_pending_reg;
  assign fifo_s_data = header_push ? {1'b0, header_reg} : {read_last_reg, data_block};

  lroc_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH),
      .AW   (FIFO_AW)
  ) u_fifo (
      .clk    (clk_per),
      .rst    (rst_per),
      .s_valid(fifo_s_valid),
      .s_data (fifo_s_data),
      .s_ready(fifo_s_ready),
      .m_valid(fifo_m_valid),
      .m_data (fifo_m_data),
      .m_ready(m_blk_ready),
      .level  (fifo_level)
  );

  assign m_blk_valid = fifo_m_valid;
  assign m_blk_data  = fifo_m_data[BLOCK_W-1:0];
  assign busy        = busy_reg;

endmodule
