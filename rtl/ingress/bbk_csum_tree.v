// Carry-save compressor of 16-bit words in ones' complement arithmetic.
module bbk_csum_tree #(
    parameter IN_WORDS  = 66,
    parameter OUT_WORDS = 4
) (
    in_words,
    out_words
);

  localparam LEVELS = 12;  // enough for 3,000 input words

  input wire [16*IN_WORDS-1:0] in_words;
  output wire [16*OUT_WORDS-1:0] out_words;

  // words left after a level of three-to-two compressors
  function integer words_after;
    input integer levels;
    integer count;
    integer step;
    begin
      count = IN_WORDS;
      for (step = 0; step < levels; step = step + 1) begin
        if (count > OUT_WORDS) begin
          count = 2 * (count / 3) + count % 3;
        end
      end
      words_after = count;
    end
  endfunction

  // LEVELS
  // Each compressor turns three words into a sum and a carry word. The carry
  // out of bit 15 weighs 2^16, which is 1 modulo 2^16 - 1, so it wraps round
  // into bit 0 and every word stays 16 bits wide.
  genvar level;
  genvar group;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam COUNT = words_after(level);
      wire [16*COUNT-1:0] vec;

      if (level == 0) begin : g_in
        assign vec = in_words;
      end else begin : g_step
        localparam PREV = words_after(level - 1);
        localparam PREV_GROUPS = PREV / 3;
        wire [16*PREV-1:0] prev = g_level[level-1].vec;

        if (PREV == COUNT) begin : g_pass
          assign vec = prev;
        end else begin : g_compress
          for (group = 0; group < PREV_GROUPS; group = group + 1) begin : g_group
            wire [15:0] a = prev[16*(3*group)+:16];
            wire [15:0] b = prev[16*(3*group+1)+:16];
            wire [15:0] c = prev[16*(3*group+2)+:16];
            wire [15:0] carry = (a & b) | (a & c) | (b & c);
            assign vec[16*(2*group)+:16]   = a ^ b ^ c;
            assign vec[16*(2*group+1)+:16] = {carry[14:0], carry[15]};
          end
          if (PREV % 3 != 0) begin : g_rest
            assign vec[16*(2*PREV_GROUPS)+:16*(PREV%3)] = prev[16*(3*PREV_GROUPS)+:16*(PREV%3)];
          end
        end
      end
    end
  endgenerate

  localparam LAST = words_after(LEVELS);

  generate
    if (LAST < OUT_WORDS) begin : g_pad
      assign out_words = {{(16 * (OUT_WORDS - LAST)) {1'b0}}, g_level[LEVELS].vec};
    end else begin : g_out
      assign out_words = g_level[LEVELS].vec;
    end
  endgenerate

endmodule
