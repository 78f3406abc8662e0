module vx_array_beat_map (
    input  logic                                       valid,
    input  vx_pkg::pos_t                               row,
    input  logic               [                  3:0] beat,
    input  vx_pkg::code_e                              row_code,
    input  vx_pkg::short_t                             row_short,
    output logic               [vx_pkg::NUM_BANKS-1:0] bank_enable,
    output vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr,
    output logic                                       single_word
);

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCK_W = POS_W - 4;

  localparam int unsigned SHAPES = 4 << SHORT_W;

  typedef logic [SHAPES-1:0][4:0] beat_table_t;

  // last beat of a line with an odd word count, and 31 for an even count
  function automatic beat_table_t single_beat_table();
    beat_table_t beats;
    for (int unsigned c = 0; c < 4; c++) begin
      for (int unsigned s = 0; s < (1 << SHORT_W); s++) begin
        beats[(c<<SHORT_W)+s] = 5'd31;
        if (c != 32'(CODE_RESERVED) && s <= short_max(code_e'(c)) && s % 2 == 1) begin
          beats[(c<<SHORT_W)+s] = 5'(line_words(code_e'(c), short_t'(s)) / 2);
        end
      end
    end
    return beats;
  endfunction

  // Single-word beats come from a constant table of code and shortening,
  // because the flag gates the write enables of every bank.
  localparam beat_table_t SINGLE_BEAT = single_beat_table();

  bank_addr_t base;

  vx_array_row_base row_base (
      .row_code(row_code),
      .row_short(row_short),
      .row_block(row[POS_W-1-:ROW_BLOCK_W]),
      .base(base)
  );

  // an odd word count leaves the last beat of a line with word 2b only
  assign single_word = {1'b0, beat} == SINGLE_BEAT[{row_code, row_short}];

  // word 2b sits in bank r mod 16 and word 2b+1 in the bank eight further on
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic odd_word;

    assign odd_word = (b >= NUM_BANKS / 2) ^ row[3];
    assign bank_enable[b] = valid && (3'(b) == row[2:0]) && !(single_word && odd_word);
    assign bank_addr[b] = base + BANK_ADDR_W'({beat, odd_word});
  end

endmodule
