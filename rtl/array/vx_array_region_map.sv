module vx_array_region_map (
    input  vx_pkg::region_t                            region,
    input  vx_pkg::code_e                              row_code,
    output vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr
);

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCK_W = 4;
  localparam int unsigned WORD_W = 5;

  logic [2:0] word_shift;
  logic [ROW_BLOCK_W-1:0] row_block;

  // words per row as a power of two
  always_comb begin
    case (row_code)
      CODE_N64:  word_shift = 3'd3;
      CODE_N128: word_shift = 3'd4;
      default:   word_shift = 3'd5;
    endcase
  end

  // a column region covers rows 8s to 8s+7, which lie in row block s/2
  assign row_block = region.column ? ROW_BLOCK_W'(region.step >> 1) : region.group;

  // the two halves of the banks hold words 2g and 2g+1 of a column region
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [WORD_W-1:0] word;
    logic odd_word;

    assign odd_word = (b >= NUM_BANKS / 2) ^ region.step[0];
    assign word = region.column ? {region.group, odd_word} : region.step;
    assign bank_addr[b] = (BANK_ADDR_W'(row_block) << word_shift) + BANK_ADDR_W'(word);
  end

endmodule
