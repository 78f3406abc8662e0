module vx_array_row_base (
    input  vx_pkg::code_e            row_code,
    input  vx_pkg::short_t           row_short,
    input  logic               [3:0] row_block,
    output vx_pkg::bank_addr_t       base
);

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCKS = MAX_N / NUM_BANKS;
  localparam int unsigned SHORTENINGS = 1 << SHORT_W;

  typedef logic [SHORTENINGS-1:0][ROW_BLOCKS-1:0][BANK_ADDR_W-1:0] dropped_table_t;

  function automatic dropped_table_t dropped_table();
    dropped_table_t words;
    for (int unsigned s = 0; s < SHORTENINGS; s++) begin
      for (int unsigned r = 0; r < ROW_BLOCKS; r++) begin
        words[s][r] = BANK_ADDR_W'(s * r);
      end
    end
    return words;
  endfunction

  // The words that the shortening removes ahead of a row block come from a
  // constant table, so that the request path holds no multiplier.
  localparam dropped_table_t DROPPED = dropped_table();

  logic [2:0] word_shift;

  always_comb begin
    case (row_code)
      CODE_N64:  word_shift = 3'd3;
      CODE_N128: word_shift = 3'd4;
      default:   word_shift = 3'd5;
    endcase
  end

  assign base = (BANK_ADDR_W'(row_block) << word_shift) - DROPPED[row_short][row_block];

endmodule
