module vx_array_once_formal #(
    // region kind of the proof: 0 rows, 1 columns, 2 depth lines
    parameter int unsigned KIND = 0
) (
    input vx_pkg::region_t        first,
    input vx_pkg::region_t        second,
    input logic            [15:0] first_lines,
    input logic            [15:0] second_lines,
    input vx_pkg::code_e          row_code,
    input vx_pkg::short_t         row_short,
    input vx_pkg::code_e          col_code,
    input vx_pkg::short_t         col_short,
    input logic                   depth_en,
    input vx_pkg::code_e          depth_code,
    input vx_pkg::short_t         depth_short
);

  import vx_pkg::*;

  // block shape
  logic [5:0] n_r_words;
  logic [5:0] n_c_words;
  logic [8:0] n_d_planes;
  logic [31:0] block_size;
  logic shape_valid;

  assign n_r_words = 6'(code_n(row_code) / LANES) - 6'(row_short);
  assign n_c_words = 6'(code_n(col_code) / LANES) - 6'(col_short);
  assign n_d_planes = depth_en ? 9'(code_n(depth_code) - 8 * depth_short) : 9'd1;
  assign block_size = 32'(n_r_words) * 32'(n_c_words) * 32'(n_d_planes) * 32'd64;
  assign shape_valid = row_code != CODE_RESERVED && col_code != CODE_RESERVED
      && 32'(row_short) <= short_max(
      row_code
  ) && 32'(col_short) <= short_max(
      col_code
  ) && (!depth_en || (depth_code != CODE_RESERVED && 32'(depth_short) <= short_max(
      depth_code
  ) && block_size <= 32'd65536));

  function automatic logic region_valid(region_t region);
    if (region.depth) begin
      return depth_en && !region.column && 9'(region.plane) < n_d_planes / 8
          && 6'(region.group) < 6'(n_c_words * 4) && 6'(region.step) < n_r_words;
    end
    if (!depth_en && region.plane != '0) begin
      return 1'b0;
    end
    if (region.column) begin
      return 9'(region.plane) < n_d_planes && 6'(region.group) < (n_r_words + 1) / 2
          && 6'(region.step) < n_c_words;
    end
    return 9'(region.plane) < n_d_planes && 6'(region.group) < (n_c_words + 1) / 2
        && 6'(region.step) < n_r_words;
  endfunction

  // depth offsets as the soft array registers them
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
  logic [NUM_BANKS-1:0] first_enable;
  logic [NUM_BANKS-1:0] second_enable;
  bank_addr_t [NUM_BANKS-1:0] first_addr;
  bank_addr_t [NUM_BANKS-1:0] second_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] first_rotation;
  logic [2:0] second_rotation;
  /* verilator lint_on UNUSEDSIGNAL */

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

  vx_array_region_map first_map (
      .region(first),
      .lines(first_lines),
      .row_words(n_r_words),
      .plane_pairs(n_c_words[0]),
      .plane_extra(plane_extra),
      .row_base(row_base),
      .block_base(block_base),
      .row_half_group(row_half_group),
      .column_half_group(column_half_group),
      .depth_offset(depth_offset),
      .bank_enable(first_enable),
      .bank_addr(first_addr),
      .rotation(first_rotation)
  );

  vx_array_region_map second_map (
      .region(second),
      .lines(second_lines),
      .row_words(n_r_words),
      .plane_pairs(n_c_words[0]),
      .plane_extra(plane_extra),
      .row_base(row_base),
      .block_base(block_base),
      .row_half_group(row_half_group),
      .column_half_group(column_half_group),
      .depth_offset(depth_offset),
      .bank_enable(second_enable),
      .bank_addr(second_addr),
      .rotation(second_rotation)
  );

  always_comb begin
    assume (first.column == (KIND == 1) && first.depth == (KIND == 2));
    assume (shape_valid);
    assume (region_valid(first));
    assume (region_valid(second));
    assume (first.column == second.column);
    assume (first.depth == second.depth);
    assume (first != second);
  end

  // two regions of one half-iteration never share a bank word
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (first_enable[b] && second_enable[b]) begin
        assert (first_addr[b] != second_addr[b]);
      end
    end
  end

endmodule
