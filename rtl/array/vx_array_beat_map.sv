module vx_array_beat_map (
    input  logic                                       valid,
    input  vx_pkg::pos_t                               row,
    input  logic               [                  3:0] beat,
    input  vx_pkg::code_e                              row_code,
    output logic               [vx_pkg::NUM_BANKS-1:0] bank_enable,
    output vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr
);

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCK_W = POS_W - 4;

  logic [2:0] word_shift;
  bank_addr_t even_addr;

  always_comb begin
    case (row_code)
      CODE_N64:  word_shift = 3'd3;
      CODE_N128: word_shift = 3'd4;
      default:   word_shift = 3'd5;
    endcase
  end

  // word 2b sits in bank r mod 16 and word 2b+1 in the bank eight further on
  assign even_addr = (BANK_ADDR_W'(row[POS_W-1-:ROW_BLOCK_W]) << word_shift) + BANK_ADDR_W'({beat, 1'b0});

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic odd_word;

    assign odd_word = (b >= NUM_BANKS / 2) ^ row[3];
    assign bank_enable[b] = valid && (3'(b) == row[2:0]);
    assign bank_addr[b] = even_addr | BANK_ADDR_W'(odd_word);
  end

endmodule
