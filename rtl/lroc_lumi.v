// =============================================================================
// lroc_lumi.v : luminosity histogram banks, nibbles and swap
// =============================================================================
`include "lroc_defs.vh"

module lroc_lumi #(
    parameter AW    = `LROC_LUMI_AW,
    parameter K_MIN = `LROC_LUMI_K_MIN
) (
    input  wire                           clk_per,
    input  wire                           rst_per,
    input  wire [    `LROC_CHIP_ID_W-1:0] chip_id,
    input  wire                           cfg_enable,
    input  wire [     `LROC_LUMI_K_W-1:0] cfg_k,
    input  wire                           s_cnt_valid,
    input  wire [`LROC_MATRIX_HITS_W-1:0] s_cnt_hits,
    input  wire [       `LROC_BCNT_W-1:0] s_cnt_bcnt,
    input  wire                           s_cnt_orbit,
    input  wire                           s_cnt_mreset,
    output wire                           m_blk_valid,
    output wire [      `LROC_BLOCK_W-1:0] m_blk_data,
    input  wire                           m_blk_ready,
    output wire                           ext_count,
    output wire [  `LROC_LH_NIBBLE_W-1:0] nibble,
    output wire [                    2:0] status
);

  localparam HITS_W = `LROC_MATRIX_HITS_W;
  localparam BCNT_W = `LROC_BCNT_W;
  localparam K_W = `LROC_LUMI_K_W;
  localparam BIN_W = `LROC_LUMI_BIN_W;
  localparam WORD_W = `LROC_LUMI_WORD_W;
  localparam NIBBLE_W = `LROC_LH_NIBBLE_W;
  localparam ORBITS_W = `LROC_LH_ORBITS_W;
  localparam BINS_W = `LROC_LH_BINS_W;
  localparam DEPTH = 1 << AW;
  localparam [AW-1:0] LAST_WORD = DEPTH - 1;
  localparam [K_W-1:0] K_LOW = K_MIN;
  localparam [BIN_W-1:0] BIN_MAX = {BIN_W{1'b1}};
  localparam [ORBITS_W-1:0] ORBITS_MAX = {ORBITS_W{1'b1}};
  localparam [ORBITS_W-1:0] ORBIT_ONE = 1;

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  // The enable and k are sampled with the counts, so a register write applies
  // from the counts of the crossing in which it lands. The orbit compare is
  // registered here from the sampled k and the orbit count, which changes
  // only in the decision stage.
  reg                 in_valid_reg;
  reg  [  HITS_W-1:0] in_hits_reg;
  reg  [  BCNT_W-1:0] in_bcnt_reg;
  reg                 in_orbit_reg;
  reg                 in_mreset_reg;
  reg                 in_enable_reg;
  reg                 in_full_reg;
  reg  [ORBITS_W-1:0] orbits_reg;
  wire [     K_W-1:0] k_used;
  wire [ORBITS_W-1:0] orbits_needed;

  assign k_used        = (cfg_k <= K_LOW) ? K_LOW : cfg_k;
  assign orbits_needed = ORBIT_ONE << k_used;

  always @(posedge clk_per) begin
    if (rst_per) begin
      in_valid_reg  <= 1'b0;
      in_hits_reg   <= {HITS_W{1'b0}};
      in_bcnt_reg   <= {BCNT_W{1'b0}};
      in_orbit_reg  <= 1'b0;
      in_mreset_reg <= 1'b0;
      in_enable_reg <= 1'b0;
      in_full_reg   <= 1'b0;
    end else begin
      in_valid_reg  <= s_cnt_valid;
      in_hits_reg   <= s_cnt_hits;
      in_bcnt_reg   <= s_cnt_bcnt;
      in_orbit_reg  <= s_cnt_orbit;
      in_mreset_reg <= s_cnt_mreset;
      in_enable_reg <= cfg_enable;
      in_full_reg   <= (orbits_reg >= orbits_needed);
    end
  end

  // ---------------------------------------------------------------------------
  // Nibble decision
  // ---------------------------------------------------------------------------
  reg                 enabled_reg;
  reg                 counting_reg;
  reg                 waiting_reg;
  reg                 acc_bank_reg;
  reg  [  BCNT_W-1:0] high_reg;
  reg  [NIBBLE_W-1:0] nibble_reg;
  reg                 ext_flag_reg;
  reg                 orbit_flag_reg;
  reg                 mreset_flag_reg;
  reg                 sat_flag_reg;
  reg                 ext_pulse_reg;
  wire [         1:0] sweep_busy;
  wire                reader_busy;
  wire                sat_found;
  wire                orbit_start;
  wire                enable_rise;
  wire                first_start;
  wire                nibble_end;
  wire                swap;
  wire                extend;
  wire                add;
  wire [  BCNT_W-1:0] high_next;
  wire [ORBITS_W-1:0] orbits_inc;

  assign orbit_start = (in_bcnt_reg == {BCNT_W{1'b0}});
  assign enable_rise = in_valid_reg & in_enable_reg & ~enabled_reg;
  assign first_start = in_valid_reg & in_enable_reg & enabled_reg & waiting_reg & orbit_start &
                       ~sweep_busy[acc_bank_reg];
  assign nibble_end = in_valid_reg & in_enable_reg & counting_reg & orbit_start & in_full_reg;
  assign swap = nibble_end & ~reader_busy & ~sweep_busy[~acc_bank_reg];
  assign extend = nibble_end & ~swap;
  assign add = in_valid_reg & in_enable_reg & (counting_reg | first_start);
  assign high_next = (in_bcnt_reg > high_reg) ? in_bcnt_reg : high_reg;
  assign orbits_inc = (orbits_reg == ORBITS_MAX) ? orbits_reg : orbits_reg + ORBIT_ONE;

  always @(posedge clk_per) begin
    if (rst_per) begin
      enabled_reg     <= 1'b0;
      counting_reg    <= 1'b0;
      waiting_reg     <= 1'b0;
      acc_bank_reg    <= 1'b0;
      orbits_reg      <= {ORBITS_W{1'b0}};
      high_reg        <= {BCNT_W{1'b0}};
      nibble_reg      <= {NIBBLE_W{1'b0}};
      ext_flag_reg    <= 1'b0;
      orbit_flag_reg  <= 1'b0;
      mreset_flag_reg <= 1'b0;
      sat_flag_reg    <= 1'b0;
      ext_pulse_reg   <= 1'b0;
    end else begin
      ext_pulse_reg <= extend & ~ext_flag_reg;

      if (in_valid_reg) begin
        enabled_reg <= in_enable_reg;

        // disable discards the nibble, enable waits for the sweep
        if (!in_enable_reg) begin
          counting_reg <= 1'b0;
          waiting_reg  <= 1'b0;
          nibble_reg   <= {NIBBLE_W{1'b0}};
        end else if (enable_rise) begin
          waiting_reg <= 1'b1;
          nibble_reg  <= {NIBBLE_W{1'b0}};
        end else if (first_start || swap) begin
          counting_reg    <= 1'b1;
          waiting_reg     <= 1'b0;
          orbits_reg      <= ORBIT_ONE;
          high_reg        <= {BCNT_W{1'b0}};
          ext_flag_reg    <= 1'b0;
          orbit_flag_reg  <= in_orbit_reg;
          mreset_flag_reg <= in_mreset_reg;
          if (swap) begin
            acc_bank_reg <= ~acc_bank_reg;
            nibble_reg   <= nibble_reg + {{(NIBBLE_W - 1) {1'b0}}, 1'b1};
          end
        end else if (counting_reg) begin
          if (orbit_start) orbits_reg <= orbits_inc;
          if (extend) ext_flag_reg <= 1'b1;
          high_reg        <= high_next;
          orbit_flag_reg  <= orbit_flag_reg | in_orbit_reg;
          mreset_flag_reg <= mreset_flag_reg | in_mreset_reg;
        end
      end

      // Items are at least four cycles apart, so the add of the nibble's
      // last count has set its flag before the swap clears it.
      if (first_start || swap) sat_flag_reg <= 1'b0;
      else if (sat_found) sat_flag_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulation: read, take the bin, add with saturation, write back
  // ---------------------------------------------------------------------------
  // The word is read two cycles after the count arrives and written back
  // three cycles later, so counts four or more cycles apart never meet.
  reg                read_valid_reg;
  reg                read_bank_reg;
  reg  [     AW-1:0] read_word_reg;
  reg                read_odd_reg;
  reg  [ HITS_W-1:0] read_hits_reg;
  reg                data_valid_reg;
  reg                data_bank_reg;
  reg  [     AW-1:0] data_word_reg;
  reg                data_odd_reg;
  reg  [ HITS_W-1:0] data_hits_reg;
  reg                take_valid_reg;
  reg                take_bank_reg;
  reg  [     AW-1:0] take_word_reg;
  reg                take_odd_reg;
  reg  [ HITS_W-1:0] take_hits_reg;
  reg  [  BIN_W-1:0] take_bin_reg;
  reg  [  BIN_W-1:0] take_other_reg;
  reg                write_valid_reg;
  reg                write_bank_reg;
  reg  [     AW-1:0] write_word_reg;
  reg  [ WORD_W-1:0] write_data_reg;
  wire [2*BIN_W-1:0] acc_bins;
  wire [    BIN_W:0] sum;
  wire [  BIN_W-1:0] bin_next;

  assign sum       = {1'b0, take_bin_reg} + {{(BIN_W + 1 - HITS_W) {1'b0}}, take_hits_reg};
  assign bin_next  = sum[BIN_W] ? BIN_MAX : sum[BIN_W-1:0];
  assign sat_found = take_valid_reg & (bin_next == BIN_MAX);

  always @(posedge clk_per) begin
    if (rst_per) begin
      read_valid_reg  <= 1'b0;
      read_bank_reg   <= 1'b0;
      read_word_reg   <= {AW{1'b0}};
      read_odd_reg    <= 1'b0;
      read_hits_reg   <= {HITS_W{1'b0}};
      data_valid_reg  <= 1'b0;
      data_bank_reg   <= 1'b0;
      data_word_reg   <= {AW{1'b0}};
      data_odd_reg    <= 1'b0;
      data_hits_reg   <= {HITS_W{1'b0}};
      take_valid_reg  <= 1'b0;
      take_bank_reg   <= 1'b0;
      take_word_reg   <= {AW{1'b0}};
      take_odd_reg    <= 1'b0;
      take_hits_reg   <= {HITS_W{1'b0}};
      take_bin_reg    <= {BIN_W{1'b0}};
      take_other_reg  <= {BIN_W{1'b0}};
      write_valid_reg <= 1'b0;
      write_bank_reg  <= 1'b0;
      write_word_reg  <= {AW{1'b0}};
      write_data_reg  <= {WORD_W{1'b0}};
    end else begin
      // a swap moves the count that starts the next nibble to the other bank
      read_valid_reg <= add;
      read_bank_reg <= swap ? ~acc_bank_reg : acc_bank_reg;
      read_word_reg <= in_bcnt_reg[AW:1];
      read_odd_reg <= in_bcnt_reg[0];
      read_hits_reg <= in_hits_reg;

      data_valid_reg <= read_valid_reg;
      data_bank_reg <= read_bank_reg;
      data_word_reg <= read_word_reg;
      data_odd_reg <= read_odd_reg;
      data_hits_reg <= read_hits_reg;

      take_valid_reg <= data_valid_reg;
      take_bank_reg <= data_bank_reg;
      take_word_reg <= data_word_reg;
      take_odd_reg <= data_odd_reg;
      take_hits_reg <= data_hits_reg;
      take_bin_reg <= data_odd_reg ? acc_bins[`LROC_LUMI_BIN_ODD] : acc_bins[`LROC_LUMI_BIN_EVEN];
      take_other_reg <= data_odd_reg ? acc_bins[`LROC_LUMI_BIN_EVEN] : acc_bins[`LROC_LUMI_BIN_ODD];

      write_valid_reg <= take_valid_reg;
      write_bank_reg <= take_bank_reg;
      write_word_reg <= take_word_reg;
      write_data_reg  <= take_odd_reg ? {1'b0, take_other_reg, bin_next} :
                                        {1'b0, bin_next, take_other_reg};
    end
  end

  // ---------------------------------------------------------------------------
  // Readout
  // ---------------------------------------------------------------------------
  wire               reader_ce;
  wire               reader_we;
  wire [     AW-1:0] reader_addr;
  wire [2*BIN_W-1:0] reader_bins;

  lroc_lumi_read #(
      .AW(AW)
  ) u_read (
      .clk_per        (clk_per),
      .rst_per        (rst_per),
      .chip_id        (chip_id),
      .start          (swap),
      .start_nibble   (nibble_reg),
      .start_orbits   (orbits_reg),
      .start_bins     (high_reg[BINS_W-1:0] + {{(BINS_W - 1) {1'b0}}, 1'b1}),
      .start_flags    ({sat_flag_reg, mreset_flag_reg, orbit_flag_reg, ext_flag_reg}),
      .start_last_word(high_reg[AW:1]),
      .ram_ce         (reader_ce),
      .ram_we         (reader_we),
      .ram_addr       (reader_addr),
      .ram_bins       (reader_bins),
      .m_blk_valid    (m_blk_valid),
      .m_blk_data     (m_blk_data),
      .m_blk_ready    (m_blk_ready),
      .busy           (reader_busy)
  );

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Both banks are swept from the first cycle after a periphery reset, and the
  // accumulating bank again on every enable. Each port serves its sweep, else
  // the accumulation when it is the accumulating bank, else the readout. The
  // three never meet on one bank. Bit 38 of a word is written as 0 and never
  // used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] ram_rdata[0:1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar index;
  generate
    for (index = 0; index < 2; index = index + 1) begin : g_bank
      localparam [0:0] ID = index;

      reg               sweep_busy_reg;
      reg  [    AW-1:0] sweep_addr_reg;
      reg               ram_ce;
      reg               ram_we;
      reg  [    AW-1:0] ram_addr;
      reg  [WORD_W-1:0] ram_wdata;
      wire              sweep_start;

      assign sweep_start       = enable_rise & (acc_bank_reg == ID);
      assign sweep_busy[index] = sweep_busy_reg;

      always @(posedge clk_per) begin
        if (rst_per) begin
          sweep_busy_reg <= 1'b1;
          sweep_addr_reg <= {AW{1'b0}};
        end else if (sweep_start) begin
          sweep_busy_reg <= 1'b1;
          sweep_addr_reg <= {AW{1'b0}};
        end else if (sweep_busy_reg) begin
          if (sweep_addr_reg == LAST_WORD) sweep_busy_reg <= 1'b0;
          sweep_addr_reg <= sweep_addr_reg + {{(AW - 1) {1'b0}}, 1'b1};
        end
      end

      always @* begin
        ram_ce    = 1'b0;
        ram_we    = 1'b0;
        ram_addr  = {AW{1'b0}};
        ram_wdata = {WORD_W{1'b0}};
        if (sweep_busy_reg) begin
          ram_ce   = 1'b1;
          ram_we   = 1'b1;
          ram_addr = sweep_addr_reg;
        end else if (read_valid_reg && (read_bank_reg == ID)) begin
          ram_ce   = 1'b1;
          ram_addr = read_word_reg;
        end else if (write_valid_reg && (write_bank_reg == ID)) begin
          ram_ce    = 1'b1;
          ram_we    = 1'b1;
          ram_addr  = write_word_reg;
          ram_wdata = write_data_reg;
        end else if (acc_bank_reg != ID) begin
          ram_ce   = reader_ce;
          ram_we   = reader_we;
          ram_addr = reader_addr;
        end
      end

      lroc_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH),
          .AW   (AW)
      ) u_ram (
          .clk  (clk_per),
          .ce   (ram_ce),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata[index])
      );
    end
  endgenerate

  // The readout never reads in a swap cycle, so both sides take their data
  // by the bank that they used for the read.
  assign acc_bins    = ram_rdata[data_bank_reg][2*BIN_W-1:0];
  assign reader_bins = ram_rdata[~acc_bank_reg][2*BIN_W-1:0];

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign ext_count = ext_pulse_reg;
  assign nibble    = nibble_reg;
  assign status    = {|sweep_busy, reader_busy, counting_reg};

endmodule
