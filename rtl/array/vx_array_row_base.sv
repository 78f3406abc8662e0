module vx_array_row_base (
    input  vx_pkg::code_e            row_code,
    input  vx_pkg::short_t           row_short,
    input  logic               [3:0] row_block,
    output vx_pkg::bank_addr_t       base
);

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCKS = MAX_N / NUM_BANKS;
  localparam int unsigned SHAPES = 4 << SHORT_W;

  typedef logic [SHAPES-1:0][ROW_BLOCKS-1:0][BANK_ADDR_W-1:0] base_table_t;

  function automatic base_table_t base_table();
    base_table_t words;
    for (int unsigned c = 0; c < 4; c++) begin
      for (int unsigned s = 0; s < (1 << SHORT_W); s++) begin
        for (int unsigned r = 0; r < ROW_BLOCKS; r++) begin
          words[(c<<SHORT_W)+s][r] = BANK_ADDR_W'(r * line_words(code_e'(c), short_t'(s)));
        end
      end
    end
    return words;
  endfunction

  // The words ahead of a row block come from a constant table of code,
  // shortening and row block, so that the request path holds no multiplier.
  localparam base_table_t BASE = base_table();

  assign base = BASE[{row_code, row_short}][row_block];

endmodule
