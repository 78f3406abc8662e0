module vx_array_map_formal #(
    // region kind of the proof: 0 rows, 1 columns, 2 depth lines
    parameter int unsigned KIND = 0
) (
    input vx_pkg::region_t                  region,
    input logic            [15:0]           lines,
    input vx_pkg::code_e                    row_code,
    input vx_pkg::short_t                   row_short,
    input vx_pkg::code_e                    col_code,
    input vx_pkg::short_t                   col_short,
    input logic                             depth_en,
    input vx_pkg::code_e                    depth_code,
    input vx_pkg::short_t                   depth_short,
    input logic            [15:0][7:0][5:0] bank_data,
    input logic            [15:0][7:0][5:0] engine_data,
    input logic            [15:0][7:0]      bank_bits,
    input logic            [15:0][7:0]      engine_bits
);

  import vx_pkg::*;

  // block shape
  logic [5:0] n_r_words;
  logic [8:0] n_r_columns;
  logic [8:0] n_c_rows;
  logic [5:0] n_c_words;
  logic [8:0] n_d_planes;
  logic [31:0] block_size;
  logic shape_valid;
  logic region_valid;

  assign n_r_words = 6'(code_n(row_code) / LANES) - 6'(row_short);
  assign n_r_columns = 9'(n_r_words) << 3;
  assign n_c_words = 6'(code_n(col_code) / LANES) - 6'(col_short);
  assign n_c_rows = 9'(n_c_words) << 3;
  assign n_d_planes = depth_en ? 9'(code_n(depth_code) - 8 * depth_short) : 9'd1;
  assign block_size = 32'(n_r_columns) * 32'(n_c_rows) * 32'(n_d_planes);

  assign shape_valid = row_code != CODE_RESERVED && col_code != CODE_RESERVED
      && 32'(row_short) <= short_max(
      row_code
  ) && 32'(col_short) <= short_max(
      col_code
  ) && (!depth_en || (depth_code != CODE_RESERVED && 32'(depth_short) <= short_max(
      depth_code
  ) && code_n(
      depth_code
  ) <= 128 && code_n(
      row_code
  ) <= 128 && code_n(
      col_code
  ) <= 128 && block_size <= 32'd65536));

  always_comb begin
    if (region.depth) begin
      region_valid = depth_en && !region.column && 9'(region.plane) < n_d_planes / 8
          && 9'(region.group) < n_c_rows / 2 && 6'(region.step) < n_r_words;
    end else if (region.column) begin
      region_valid = 9'(region.plane) < n_d_planes && 6'(region.group) < (n_r_words + 1) / 2
          && 9'(region.step) < n_c_rows / 8;
    end else begin
      region_valid = 9'(region.plane) < n_d_planes && 6'(region.group) < (n_c_words + 1) / 2
          && 6'(region.step) < n_r_words;
    end
  end

  // Depth offsets as the soft array registers them: word offset of the row
  // block of plane 8t+k from that of plane 8t, with (entry 1) or without
  // the carry of a half block.
  bank_addr_t [7:0][1:0] depth_offset;

  for (genvar k = 0; k < 8; k++) begin : g_offset
    logic [8:0] half_blocks;

    assign half_blocks = 9'(k) * 9'(n_c_words);
    for (genvar c = 0; c < 2; c++) begin : g_carry
      assign depth_offset[k][c] = 9'(((half_blocks >> 1) + 9'(c) * 9'(half_blocks[0])) * 9'(n_r_words));
    end
  end

  // per-block row bases and plane multiple, as the soft array registers them
  bank_addr_t [15:0] row_base;
  bank_addr_t [7:0] block_base;
  logic [3:0] plane_extra;

  for (genvar b = 0; b < 16; b++) begin : g_row_base
    vx_array_row_base row_base_table (
        .row_code(row_code),
        .row_short(row_short),
        .row_block(7'(b)),
        .base(row_base[b])
    );
  end

  for (genvar b = 0; b < 8; b++) begin : g_block_base
    vx_array_row_base block_base_table (
        .row_code(row_code),
        .row_short(row_short),
        .row_block(7'(16 * b)),
        .base(block_base[b])
    );
  end

  for (genvar m = 0; m < 4; m++) begin : g_plane_extra
    assign plane_extra[m] = n_c_words == 6'(5 + m);
  end

  logic [4:0] row_half_group;
  logic [4:0] column_half_group;
  logic [NUM_BANKS-1:0] bank_enable;
  bank_addr_t [NUM_BANKS-1:0] bank_addr;
  logic [2:0] rotation;
  logic [NUM_ENGINES-1:0][LANES-1:0][LLR_W-1:0] gathered;
  logic [NUM_BANKS-1:0][LANES-1:0][LLR_W-1:0] scattered;
  logic [NUM_ENGINES-1:0][LANES-1:0] gathered_bits;
  logic [NUM_BANKS-1:0][LANES-1:0] scattered_bits;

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
      .lines(lines),
      .row_words(n_r_words),
      .plane_pairs(n_c_words[0]),
      .plane_extra(plane_extra),
      .row_base(row_base),
      .block_base(block_base),
      .row_half_group(row_half_group),
      .column_half_group(column_half_group),
      .depth_offset(depth_offset),
      .bank_enable(bank_enable),
      .bank_addr(bank_addr),
      .rotation(rotation)
  );

  vx_array_gather #(
      .LANE_W(LLR_W)
  ) gather (
      .column(region.column),
      .depth(region.depth),
      .plane_pairs(col_short[0]),
      .rotation(rotation),
      .bank_word(bank_data),
      .engine_word(gathered)
  );

  vx_array_scatter #(
      .LANE_W(LLR_W)
  ) scatter (
      .column(region.column),
      .depth(region.depth),
      .plane_pairs(col_short[0]),
      .rotation(rotation),
      .engine_word(engine_data),
      .bank_word(scattered)
  );

  vx_array_gather #(
      .LANE_W(1)
  ) gather_bits (
      .column(region.column),
      .depth(region.depth),
      .plane_pairs(col_short[0]),
      .rotation(rotation),
      .bank_word(bank_bits),
      .engine_word(gathered_bits)
  );

  vx_array_scatter #(
      .LANE_W(1)
  ) scatter_bits (
      .column(region.column),
      .depth(region.depth),
      .plane_pairs(col_short[0]),
      .rotation(rotation),
      .engine_word(engine_bits),
      .bank_word(scattered_bits)
  );

  // Word w of the region, from the region definition: engine w of a row
  // region, row 8s + w mod 8 and word 2g + w div 8 of a column region, and
  // plane 8t + w div 2 and row 2g + w mod 2 of a depth region.
  logic [15:0][6:0] plane;
  logic [15:0][8:0] row;
  logic [15:0][5:0] word;
  logic [15:0][11:0] flat_row;
  logic [15:0][3:0] bank;
  logic [15:0][8:0] address;
  logic [15:0] in_block;

  for (genvar w = 0; w < 16; w++) begin : g_word
    logic [3:0] psi;

    always_comb begin
      if (region.depth) begin
        plane[w] = 7'(8 * region.plane + w / 2);
        row[w]   = 9'(2 * region.group + w % 2);
        word[w]  = 6'(region.step);
      end else if (region.column) begin
        plane[w] = 7'(region.plane);
        row[w]   = 9'(8 * region.step + w % 8);
        word[w]  = 6'(2 * region.group + w / 8);
      end else begin
        plane[w] = 7'(region.plane);
        row[w]   = 9'(16 * region.group + w);
        word[w]  = 6'(region.step);
      end
    end

    assign psi = n_c_words[0] ? 4'(2 * (plane[w] / 2)) : 4'(2 * plane[w]);
    assign flat_row[w] = 12'(plane[w]) * 12'(n_c_rows) + 12'(row[w]);
    assign bank[w] = 4'(flat_row[w] + 12'(8 * word[w]) + 12'(psi));
    assign address[w] = 9'(12'(flat_row[w] / 16) * 12'(n_r_words) + 12'(word[w]));
    assign in_block[w] = plane[w] < n_d_planes && row[w] < n_c_rows && word[w] < n_r_words
        && (region.depth || region.column || lines[w]);
  end

  always_comb begin
    assume (region.column == (KIND == 1) && region.depth == (KIND == 2));
    assume (shape_valid);
    assume (region_valid);
    assume (depth_en || region.plane == '0);
  end

  // every word inside the block lies in its own bank at its own address
  always_comb begin
    for (int w = 0; w < 16; w++) begin
      if (in_block[w]) begin
        assert (bank_enable[bank[w]]);
        assert (bank_addr[bank[w]] == address[w]);
      end
    end
  end

  // the sixteen words of the region lie in sixteen banks
  always_comb begin
    for (int v = 0; v < 16; v++) begin
      for (int w = v + 1; w < 16; w++) begin
        assert (bank[v] != bank[w]);
      end
    end
  end

  // a requested bank holds a word inside the block, so no request leaves the block
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic claimed;
      claimed = 1'b0;
      for (int w = 0; w < 16; w++) begin
        if (in_block[w] && 32'(bank[w]) == b) begin
          claimed = 1'b1;
        end
      end
      assert (bank_enable[b] == claimed);
    end
  end

  // every engine lane meets lane l of word w, on reads and on writes
  always_comb begin
    int w;
    int l;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int i = 0; i < LANES; i++) begin
        if (region.depth) begin
          w = 2 * i + e / 8;
          l = e % 8;
        end else if (region.column) begin
          w = 8 * (e / 8) + i;
          l = e % 8;
        end else begin
          w = e;
          l = i;
        end
        assert (gathered[e][i] == bank_data[bank[w]][l]);
        assert (scattered[bank[w]][l] == engine_data[e][i]);
        assert (gathered_bits[e][i] == bank_bits[bank[w]][l]);
        assert (scattered_bits[bank[w]][l] == engine_bits[e][i]);
      end
    end
  end

endmodule
