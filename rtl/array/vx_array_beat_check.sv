module vx_array_beat_check (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       valid,
    input vx_pkg::flat_row_t                          row,
    input vx_pkg::plane_t                             plane,
    input logic               [                  3:0] beat,
    input vx_pkg::code_e                              row_code,
    input vx_pkg::short_t                             row_short,
    input vx_pkg::code_e                              col_code,
    input vx_pkg::short_t                             col_short,
    input logic               [vx_pkg::NUM_BANKS-1:0] bank_enable,
    input vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr,
    input logic                                       single_word
);

`ifndef SYNTHESIS
  import vx_pkg::*;

  logic [3:0] rotation;

  assign rotation = plane_rotation(plane, col_code, col_short);

  // a beat is words 2b and 2b+1 of its row, or 2b alone at the end of the row
  logic [NUM_BANKS-1:0] expected_banks;

  always_comb begin
    expected_banks = '0;
    if (valid) begin
      expected_banks[flat_word_bank(32'(row), 2*32'(beat), rotation)] = 1'b1;
      if (2 * 32'(beat) + 1 < line_words(row_code, row_short)) begin
        expected_banks[flat_word_bank(32'(row), 2*32'(beat)+1, rotation)] = 1'b1;
      end
    end
  end

  // Every requested bank of a beat must reach a word of the beat's own row
  // inside the row. The row is found back from the bank and the address,
  // among the sixteen rows of the address's row block, which all have the
  // rotation of the beat's plane. A 2D block sends plane 0 and may leave
  // its column shape out.
  function automatic logic beat_word_inside(int unsigned bank, bank_addr_t addr,
                                            flat_row_t row_index, int unsigned beat_index);
    int unsigned words;
    int unsigned word;
    int unsigned block;
    int unsigned flat_row;
    words = line_words(row_code, row_short);
    word  = 32'(addr) % words;
    block = 32'(addr) / words;
    for (int unsigned x = 0; x < NUM_BANKS; x++) begin
      flat_row = NUM_BANKS * block + x;
      if (32'(flat_word_bank(flat_row, word, rotation)) == bank) begin
        return flat_row == 32'(row_index) && word / 2 == beat_index;
      end
    end
    return 1'b0;
  endfunction

  logic outside;

  always_comb begin
    outside = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (bank_enable[b] && !beat_word_inside(b, bank_addr[b], row, 32'(beat))) begin
        outside = 1'b1;
      end
    end
  end

  logic single_expected;
  logic plane_matches;

  assign single_expected = 2 * 32'(beat) + 1 == line_words(row_code, row_short);
  assign plane_matches   = 32'(row) / line_n(col_code, col_short) == 32'(plane);

  a_single_word :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> single_word == single_expected);

  a_plane_of_row :
  assert property (@(posedge clk) disable iff (!rst_n) valid && plane != '0 |-> plane_matches)
  else $error("vx_array_beat_check: flat row %0d does not lie in plane %0d", row, plane);

  a_beat_banks_requested :
  assert property (@(posedge clk) disable iff (!rst_n) bank_enable == expected_banks)
  else $error("vx_array_beat_check: banks %b requested, %b expected", bank_enable, expected_banks);

  a_beat_inside_row :
  assert property (@(posedge clk) disable iff (!rst_n) !outside)
  else $error("vx_array_beat_check: beat %0d of row %0d outside its row", beat, row);
`endif

endmodule
