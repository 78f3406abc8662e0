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

  logic [4:0] half_words;
  bank_addr_t base;

  always_comb begin
    case (row_code)
      CODE_N64:  half_words = 5'd4;
      CODE_N128: half_words = 5'd8;
      default:   half_words = 5'd16;
    endcase
  end

  vx_array_row_base row_base (
      .row_code(row_code),
      .row_short(row_short),
      .row_block(row[POS_W-1-:ROW_BLOCK_W]),
      .base(base)
  );

  // an odd word count leaves the last beat of a line with word 2b only
  assign single_word = row_short[0] && {1'b0, beat} + 5'((5'(row_short) + 1'b1) >> 1) == half_words;

  // word 2b sits in bank r mod 16 and word 2b+1 in the bank eight further on
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic odd_word;

    assign odd_word = (b >= NUM_BANKS / 2) ^ row[3];
    assign bank_enable[b] = valid && (3'(b) == row[2:0]) && !(single_word && odd_word);
    assign bank_addr[b] = base + BANK_ADDR_W'({beat, odd_word});
  end

endmodule
