module vx_array_beat_map (
    input  logic                                       valid,
    input  vx_pkg::flat_row_t                          row,
    // only the parity of n_c'/8 and the low plane bits set the rotation
    /* verilator lint_off UNUSEDSIGNAL */
    input  vx_pkg::plane_t                             plane,
    input  logic               [                  3:0] beat,
    input  vx_pkg::code_e                              row_code,
    input  vx_pkg::short_t                             row_short,
    input  vx_pkg::code_e                              col_code,
    input  vx_pkg::short_t                             col_short,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               [vx_pkg::NUM_BANKS-1:0] bank_enable,
    output vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr,
    output logic                                       single_word,
    output logic               [                  3:0] first_bank
);

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCK_W = FLAT_ROW_W - 4;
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
      .row_block(row[FLAT_ROW_W-1-:ROW_BLOCK_W]),
      .base(base)
  );

  // an odd word count leaves the last beat of a line with word 2b only
  assign single_word = {1'b0, beat} == SINGLE_BEAT[{row_code, row_short}];

  // Plane rotation, which pairs planes 2k and 2k+1 when n_c'/8 is odd.
  // The column codes have an even n/8, so the shortening gives the parity.
  logic [3:0] rotation;

  assign rotation   = col_short[0] ? {plane[3:1], 1'b0} : {plane[2:0], 1'b0};
  assign first_bank = row[3:0] + rotation;

  // word 2b sits in the first bank and word 2b+1 in the bank eight further on
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic odd_word;

    assign odd_word = (b >= NUM_BANKS / 2) ^ first_bank[3];
    assign bank_enable[b] = valid && (3'(b) == first_bank[2:0]) && !(single_word && odd_word);
    assign bank_addr[b] = base + BANK_ADDR_W'({beat, odd_word});
  end

endmodule
