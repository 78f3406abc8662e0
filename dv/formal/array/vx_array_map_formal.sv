module vx_array_map_formal (
    input vx_pkg::region_t                  region,
    input vx_pkg::code_e                    row_code,
    input vx_pkg::short_t                   row_short,
    input vx_pkg::code_e                    col_code,
    input vx_pkg::short_t                   col_short,
    input logic            [15:0][7:0][5:0] bank_data,
    input logic            [15:0][7:0][5:0] engine_data,
    input logic            [15:0][7:0]      bank_bits,
    input logic            [15:0][7:0]      engine_bits
);

  import vx_pkg::*;

  localparam int unsigned POSITIONS = NUM_ENGINES * LANES;

  logic [NUM_BANKS-1:0] bank_enable;
  bank_addr_t [NUM_BANKS-1:0] bank_addr;
  logic [NUM_ENGINES-1:0][LANES-1:0][LLR_W-1:0] gathered;
  logic [NUM_BANKS-1:0][LANES-1:0][LLR_W-1:0] scattered;
  logic [NUM_ENGINES-1:0][LANES-1:0] gathered_bits;
  logic [NUM_BANKS-1:0][LANES-1:0] scattered_bits;

  logic [4:0] row_half_group;
  logic [4:0] column_half_group;

  vx_array_half_group row_half (
      .code(col_code),
      .shortening(col_short),
      .group(row_half_group)
  );

  vx_array_half_group column_half (
      .code(row_code),
      .shortening(row_short),
      .group(column_half_group)
  );

  vx_array_region_map map (
      .region(region),
      .row_code(row_code),
      .row_short(row_short),
      .row_half_group(row_half_group),
      .column_half_group(column_half_group),
      .bank_enable(bank_enable),
      .bank_addr(bank_addr)
  );

  vx_array_gather #(
      .LANE_W(LLR_W)
  ) gather (
      .column(region.column),
      .swap(region.step[0]),
      .bank_word(bank_data),
      .engine_word(gathered)
  );

  vx_array_scatter #(
      .LANE_W(LLR_W)
  ) scatter (
      .column(region.column),
      .swap(region.step[0]),
      .engine_word(engine_data),
      .bank_word(scattered)
  );

  vx_array_gather #(
      .LANE_W(1)
  ) gather_bits (
      .column(region.column),
      .swap(region.step[0]),
      .bank_word(bank_bits),
      .engine_word(gathered_bits)
  );

  vx_array_scatter #(
      .LANE_W(1)
  ) scatter_bits (
      .column(region.column),
      .swap(region.step[0]),
      .engine_word(engine_bits),
      .bank_word(scattered_bits)
  );

  // position of every engine lane, from the region definition
  logic [7:0] n_r_words;
  logic [8:0] n_r_columns;
  logic [8:0] n_c_rows;
  logic region_valid;
  logic [POSITIONS-1:0][7:0] row;
  logic [POSITIONS-1:0][7:0] col;
  logic [POSITIONS-1:0][4:0] word;
  logic [POSITIONS-1:0][3:0] bank;
  logic [POSITIONS-1:0][8:0] address;
  logic [POSITIONS-1:0] in_block;

  assign n_r_words = 8'(code_n(row_code) / LANES) - 8'(row_short);
  assign n_r_columns = 9'(n_r_words) << 3;
  assign n_c_rows = 9'(code_n(col_code)) - (9'(col_short) << 3);
  assign region_valid = region.column ?
      (9'(region.group) < 9'((n_r_words + 1) / 2) && 9'(region.step) < n_c_rows / 8) :
      (9'(region.group) < (n_c_rows / 8 + 1) / 2 && 9'(region.step) < 9'(n_r_words));

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      localparam int P = e * LANES + i;
      assign row[P] = region.column ? 8'(8 * region.step + i) : 8'(16 * region.group + e);
      assign col[P] = region.column ? 8'(16 * region.group + e) : 8'(8 * region.step + i);
      assign word[P] = 5'(col[P] / 8);
      assign bank[P] = 4'((row[P] + 8 * word[P]) % 16);
      assign address[P] = 9'((row[P] / 16) * n_r_words + word[P]);
      assign in_block[P] = 9'(row[P]) < n_c_rows && 9'(col[P]) < n_r_columns;
    end
  end

  always_comb begin
    assume (row_code != CODE_RESERVED);
    assume (col_code != CODE_RESERVED);
    assume (32'(row_short) <= short_max(row_code));
    assume (32'(col_short) <= short_max(col_code));
    assume (region_valid);
  end

  // every lane inside the block meets its own position, in a bank at the address of its word
  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      if (in_block[p]) begin
        assert (bank_enable[bank[p]]);
        assert (bank_addr[bank[p]] == address[p]);
      end
      assert (gathered[p/LANES][p%LANES] == bank_data[bank[p]][col[p]%8]);
      assert (scattered[bank[p]][col[p]%8] == engine_data[p/LANES][p%LANES]);
      assert (gathered_bits[p/LANES][p%LANES] == bank_bits[bank[p]][col[p]%8]);
      assert (scattered_bits[bank[p]][col[p]%8] == engine_bits[p/LANES][p%LANES]);
    end
  end

  // the sixteen words of the region lie in sixteen banks
  logic [NUM_BANKS-1:0][3:0] word_bank_of;

  for (genvar w = 0; w < NUM_BANKS; w++) begin : g_word
    logic [7:0] word_row;
    logic [4:0] word_index;

    assign word_row = region.column ? 8'(8 * region.step + w % 8) : 8'(16 * region.group + w);
    assign word_index = region.column ? 5'(2 * region.group + w / 8) : region.step;
    assign word_bank_of[w] = 4'((word_row + 8 * word_index) % 16);
  end

  always_comb begin
    for (int v = 0; v < NUM_BANKS; v++) begin
      for (int w = v + 1; w < NUM_BANKS; w++) begin
        assert (word_bank_of[v] != word_bank_of[w]);
      end
    end
  end

  // a requested bank holds a word of a lane inside the block, so no request leaves the block
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic claimed;
      claimed = 1'b0;
      for (int p = 0; p < POSITIONS; p++) begin
        if (in_block[p] && 32'(bank[p]) == b) begin
          claimed = 1'b1;
        end
      end
      assert (bank_enable[b] == claimed);
    end
  end

endmodule
