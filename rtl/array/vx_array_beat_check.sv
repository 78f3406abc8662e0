module vx_array_beat_check (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       valid,
    input vx_pkg::pos_t                               row,
    input logic               [                  3:0] beat,
    input vx_pkg::code_e                              row_code,
    input vx_pkg::short_t                             row_short,
    input logic               [vx_pkg::NUM_BANKS-1:0] bank_enable,
    input vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr,
    input logic                                       single_word
);

`ifndef SYNTHESIS
  import vx_pkg::*;

  // a beat is words 2b and 2b+1 of its row, or 2b alone at the end of the row
  logic [NUM_BANKS-1:0] expected_banks;

  always_comb begin
    expected_banks = '0;
    if (valid) begin
      expected_banks[word_bank(32'(row), 2*32'(beat))] = 1'b1;
      if (2 * 32'(beat) + 1 < line_words(row_code, row_short)) begin
        expected_banks[word_bank(32'(row), 2*32'(beat)+1)] = 1'b1;
      end
    end
  end

  // Every requested bank of a beat must reach a word of the beat's own row
  // inside the row. The word is found back from the bank and the address.
  function automatic logic beat_word_inside(int unsigned bank, bank_addr_t addr, pos_t row_index,
                                            int unsigned beat_index, code_e code,
                                            short_t shortening);
    int unsigned words;
    int unsigned word;
    int unsigned reached_row;
    words = line_words(code, shortening);
    word = 32'(addr) % words;
    reached_row = NUM_BANKS * (32'(addr) / words) + (bank + NUM_BANKS - 8 * (word % 2)) % NUM_BANKS;
    return reached_row == 32'(row_index) && word / 2 == beat_index && word < words;
  endfunction

  logic outside;

  always_comb begin
    outside = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (bank_enable[b] && !beat_word_inside(
              b, bank_addr[b], row, 32'(beat), row_code, row_short
          )) begin
        outside = 1'b1;
      end
    end
  end

  logic single_expected;

  assign single_expected = 2 * 32'(beat) + 1 == line_words(row_code, row_short);

  a_single_word :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> single_word == single_expected);

  a_beat_banks_requested :
  assert property (@(posedge clk) disable iff (!rst_n) bank_enable == expected_banks)
  else $error("vx_array_beat_check: banks %b requested, %b expected", bank_enable, expected_banks);

  a_beat_inside_row :
  assert property (@(posedge clk) disable iff (!rst_n) !outside)
  else $error("vx_array_beat_check: beat %0d of row %0d outside its row", beat, row);
`endif

endmodule
