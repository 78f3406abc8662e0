module vx_array_row_base (
    input  vx_pkg::code_e                               row_code,
    input  vx_pkg::short_t                              row_short,
    input  logic               [vx_pkg::FLAT_ROW_W-5:0] row_block,
    output vx_pkg::bank_addr_t                          base
);

  import vx_pkg::*;

  localparam int unsigned LOW_BLOCKS = 16;
  localparam int unsigned HIGH_BLOCKS = 1 << (FLAT_ROW_W - 8);
  localparam int unsigned SHAPES = 4 << SHORT_W;

  typedef logic [SHAPES-1:0][LOW_BLOCKS-1:0][BANK_ADDR_W-1:0] low_table_t;
  typedef logic [SHAPES-1:0][HIGH_BLOCKS-1:0][BANK_ADDR_W-1:0] high_table_t;

  function automatic low_table_t low_table();
    low_table_t words;
    for (int unsigned c = 0; c < 4; c++) begin
      for (int unsigned s = 0; s < (1 << SHORT_W); s++) begin
        for (int unsigned r = 0; r < LOW_BLOCKS; r++) begin
          words[(c<<SHORT_W)+s][r] = BANK_ADDR_W'(r * line_words(code_e'(c), short_t'(s)));
        end
      end
    end
    return words;
  endfunction

  function automatic high_table_t high_table();
    high_table_t words;
    for (int unsigned c = 0; c < 4; c++) begin
      for (int unsigned s = 0; s < (1 << SHORT_W); s++) begin
        for (int unsigned r = 0; r < HIGH_BLOCKS; r++) begin
          words[(c<<SHORT_W)+s][r] =
              BANK_ADDR_W'(LOW_BLOCKS * r * line_words(code_e'(c), short_t'(s)));
        end
      end
    end
    return words;
  endfunction

  // The words ahead of a row block come from two constant tables of code,
  // shortening and row block, so that the request path holds no multiplier.
  // Only a 3D block reaches row blocks past 15, whose words the second table
  // adds in steps of sixteen blocks.
  localparam low_table_t LOW = low_table();
  localparam high_table_t HIGH = high_table();

  assign base = LOW[{row_code, row_short}][row_block[3:0]]
      + HIGH[{row_code, row_short}][row_block[FLAT_ROW_W-5:4]];

endmodule
