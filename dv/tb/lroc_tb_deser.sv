// =============================================================================
// lroc_tb_deser.sv : deserializer model of the merging input
// =============================================================================
`timescale 1ns / 1ps

module lroc_tb_deser (
    input  logic        clk_bx,
    input  logic [31:0] word_i,
    output logic [31:0] word_o
);

  // The testbench carries no coverage counters.
  // verilator coverage_off

  localparam int HISTORY = 64;

  int unsigned bit_offset = 0;
  int unsigned delay      = 1;

  // words taken from the sender, oldest first
  logic        [31:0] words         [$];
  longint             first_word    = 0;
  longint             crossing      = -1;
  longint             shift         = 0;

  initial word_o = '0;

  // Bits from the sender's stream, with zeros before its first word.
  function automatic logic [31:0] word_at(longint index);
    int slot;
    if (index < first_word || index >= first_word + longint'(words.size())) return '0;
    slot = int'(index - first_word);
    return words[slot];
  endfunction

  // The output word starts at stream bit position, counted from bit 31 of the
  // first word taken. A position ahead of the last word taken cannot be met
  // at this delay, which a word drop at one crossing of delay asks for.
  function automatic logic [31:0] word_from(longint position);
    longint      index;
    int          offset;
    logic [63:0] pair;
    index  = position >>> 5;
    offset = int'(position & 31);
    if (index + ((offset == 0) ? 0 : 1) > crossing) begin
      $error("deserializer model: position %0d is ahead of the sender (delay %0d, offset %0d)",
             position, delay, bit_offset);
      return '0;
    end
    pair = {word_at(index), word_at(index + 1)} << offset;
    return pair[63:32];
  endfunction

  always @(posedge clk_bx) begin
    longint position;
    crossing++;
    words.push_back(word_i);
    if (words.size() > HISTORY) begin
      void'(words.pop_front());
      first_word++;
    end
    position = 32 * (crossing - longint'(delay) + 1) - longint'(bit_offset) + shift;
    if (position < 32 * first_word && first_word > 0)
      $error("deserializer model: position %0d older than the kept history", position);
    word_o <= word_from(position);
  end

  // ---------------------------------------------------------------------------
  // Slips
  // ---------------------------------------------------------------------------
  // A dropped word shortens the delay by one crossing, so it needs a delay of
  // two crossings or more.
  task automatic drop_word();
    shift += 32;
  endtask

  task automatic repeat_word();
    shift -= 32;
  endtask

  task automatic slip_bits(int unsigned n);
    shift -= longint'(n);
  endtask

endmodule
