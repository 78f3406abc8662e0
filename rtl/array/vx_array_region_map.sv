module vx_array_region_map (
    input  vx_pkg::region_t                                   region,
    input  logic               [vx_pkg::NUM_ENGINES-1:0]      lines,
    input  logic               [                    5:0]      row_words,
    input  logic                                              plane_pairs,
    input  logic               [                    3:0]      plane_extra,
    input  vx_pkg::bank_addr_t [                   15:0]      row_base,
    input  vx_pkg::bank_addr_t [                    7:0]      block_base,
    input  logic               [                    4:0]      row_half_group,
    input  logic               [                    4:0]      column_half_group,
    input  vx_pkg::bank_addr_t [                    7:0][1:0] depth_offset,
    output logic               [  vx_pkg::NUM_BANKS-1:0]      bank_enable,
    output vx_pkg::bank_addr_t [  vx_pkg::NUM_BANKS-1:0]      bank_addr,
    output logic               [                    2:0]      rotation
);

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCK_W = FLAT_ROW_W - 4;

  // The soft array registers the start of the region between the two
  // halves, which it takes from this file so that every list and proof that
  // reads the map reads both.
  logic [ROW_BLOCK_W-1:0]      row_block;
  logic                        half_block;
  logic [            3:0]      first_bank;
  logic [  NUM_BANKS-1:0][3:0] bank_index;
  logic [  NUM_BANKS-1:0][2:0] bank_plane;

  vx_array_region_start start (
      .region(region),
      .plane_pairs(plane_pairs),
      .plane_extra(plane_extra),
      .row_block(row_block),
      .half_block(half_block),
      .first_bank(first_bank),
      .bank_index(bank_index),
      .bank_plane(bank_plane)
  );

  vx_array_region_banks banks (
      .region(region),
      .lines(lines),
      .row_block(row_block),
      .half_block(half_block),
      .first_bank(first_bank),
      .bank_index(bank_index),
      .bank_plane(bank_plane),
      .row_words(row_words),
      .row_base(row_base),
      .block_base(block_base),
      .row_half_group(row_half_group),
      .column_half_group(column_half_group),
      .depth_offset(depth_offset),
      .bank_enable(bank_enable),
      .bank_addr(bank_addr),
      .rotation(rotation)
  );

endmodule

/* verilator lint_off DECLFILENAME */
module vx_array_region_start (
    input  vx_pkg::region_t                               region,
    input  logic                                          plane_pairs,
    input  logic            [                   3:0]      plane_extra,
    output logic            [vx_pkg::FLAT_ROW_W-5:0]      row_block,
    output logic                                          half_block,
    output logic            [                   3:0]      first_bank,
    output logic            [ vx_pkg::NUM_BANKS-1:0][3:0] bank_index,
    output logic            [ vx_pkg::NUM_BANKS-1:0][2:0] bank_plane
);
  /* verilator lint_on DECLFILENAME */

  import vx_pkg::*;

  localparam int unsigned PLANE_ROWS_W = PLANE_W + 3;
  localparam int unsigned ROW_BLOCK_W = FLAT_ROW_W - 4;

  // Columns of a 3D block are 32 to 64 rows long (4 to 8 words), and a 2D
  // block has plane 0, so z n_c'/8 is z times 4 plus the one-hot
  // plane_extra (4 to 8). The multiple is summed from the bits of that
  // factor, because the factor comes from the shape registers and only the
  // plane is late.
  logic [3:0] factor;

  assign factor = {
    plane_extra[3],
    !plane_extra[3],
    plane_extra[1] | plane_extra[2],
    plane_extra[0] | plane_extra[2]
  };

  function automatic logic [PLANE_ROWS_W-1:0] multiple_term(plane_t plane, int unsigned bit_index,
                                                            logic [3:0] bits);
    return bits[bit_index] ? PLANE_ROWS_W'(plane) << bit_index : '0;
  endfunction

  // First flat row of the region, in units of eight rows. The row and column
  // sums take the region's own rows as one more term, and a depth region
  // starts on a whole row block, so its rows need no sum.
  logic [PLANE_ROWS_W-1:0] line_rows;
  logic [PLANE_ROWS_W-1:0] depth_blocks;
  logic [PLANE_ROWS_W-1:0] row_rows;
  logic [PLANE_ROWS_W-1:0] column_rows;

  assign row_rows = multiple_term(
      region.plane, 0, factor
  ) + multiple_term(
      region.plane, 1, factor
  ) + multiple_term(
      region.plane, 2, factor
  ) + multiple_term(
      region.plane, 3, factor
  ) + PLANE_ROWS_W'({region.group, 1'b0});
  assign column_rows = multiple_term(
      region.plane, 0, factor
  ) + multiple_term(
      region.plane, 1, factor
  ) + multiple_term(
      region.plane, 2, factor
  ) + multiple_term(
      region.plane, 3, factor
  ) + PLANE_ROWS_W'(region.step);
  assign depth_blocks = multiple_term(
      plane_t'(region.plane[2:0]), 0, factor
  ) + multiple_term(
      plane_t'(region.plane[2:0]), 1, factor
  ) + multiple_term(
      plane_t'(region.plane[2:0]), 2, factor
  ) + multiple_term(
      plane_t'(region.plane[2:0]), 3, factor
  );
  assign line_rows = region.column ? column_rows : row_rows;

  assign row_block = region.depth ? ROW_BLOCK_W'({depth_blocks, region.group[4:3]})
      : ROW_BLOCK_W'(line_rows >> 1);

  // row and column regions of odd planes of paired planes start half a block in
  assign half_block = !region.depth && region.plane[0] && factor[0];

  // Bank of the first word of the region, in steps of two banks. Row and
  // column regions start at flat row z n_c', which is 8 mod 16 on odd planes
  // of paired planes. A depth region starts at plane 8t, whose rotation is
  // 8t mod 16 with paired planes and 0 otherwise.
  logic [3:0] rotation_psi;

  assign rotation_psi = plane_pairs ? {region.plane[3:1], 1'b0} : {region.plane[2:0], 1'b0};

  always_comb begin
    if (region.depth) begin
      first_bank = {region.group[2:0], 1'b0}
          + {region.step[0] ^ (region.plane[0] & plane_pairs), 3'b000};
    end else begin
      first_bank = rotation_psi + {region.step[0] ^ half_block, 3'b000};
    end
  end

  // place of each bank's word in the region, and its plane in a depth region
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_index[b] = 4'(b) - first_bank;
    assign bank_plane[b] = plane_pairs ? {bank_index[b][2:1], bank_index[b][3]}
        : bank_index[b][3:1];
  end

endmodule

/* verilator lint_off DECLFILENAME */
module vx_array_region_banks (
    // the plane reaches the banks only through the start of the region
    /* verilator lint_off UNUSEDSIGNAL */
    input  vx_pkg::region_t                                   region,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [vx_pkg::NUM_ENGINES-1:0]      lines,
    input  logic               [ vx_pkg::FLAT_ROW_W-5:0]      row_block,
    input  logic                                              half_block,
    // the rotation takes the first bank in steps of two banks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [                    3:0]      first_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [  vx_pkg::NUM_BANKS-1:0][3:0] bank_index,
    input  logic               [  vx_pkg::NUM_BANKS-1:0][2:0] bank_plane,
    input  logic               [                    5:0]      row_words,
    input  vx_pkg::bank_addr_t [                   15:0]      row_base,
    input  vx_pkg::bank_addr_t [                    7:0]      block_base,
    input  logic               [                    4:0]      row_half_group,
    input  logic               [                    4:0]      column_half_group,
    input  vx_pkg::bank_addr_t [                    7:0][1:0] depth_offset,
    output logic               [  vx_pkg::NUM_BANKS-1:0]      bank_enable,
    output vx_pkg::bank_addr_t [  vx_pkg::NUM_BANKS-1:0]      bank_addr,
    output logic               [                    2:0]      rotation
);
  /* verilator lint_on DECLFILENAME */

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCK_W = FLAT_ROW_W - 4;

  // The words ahead of the row block come from per-block registers of the
  // row shape, sixteen blocks at a time and then single blocks.
  bank_addr_t base;

  assign base = row_base[row_block[3:0]] + block_base[row_block[ROW_BLOCK_W-1:4]];

  assign rotation = first_bank[3:1];

  // Half-empty last groups leave eight banks unrequested, because the words
  // past the block alias live words.
  logic row_half;
  logic column_half;

  assign row_half    = region.group == row_half_group;
  assign column_half = region.group == column_half_group;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [3:0] index;
    bank_addr_t word;
    bank_addr_t offset;

    assign index = bank_index[b];

    always_comb begin
      if (region.depth) begin
        word = BANK_ADDR_W'(region.step);
        offset = depth_offset[bank_plane[b]][region.group[2]];
        bank_enable[b] = 1'b1;
      end else if (region.column) begin
        word = BANK_ADDR_W'({region.group, index[3]});
        offset = '0;
        bank_enable[b] = !(column_half && index[3]);
      end else begin
        // rows 8 to 15 of a region on an odd plane lie in the next row block
        word = BANK_ADDR_W'(region.step);
        offset = half_block && index[3] ? BANK_ADDR_W'(row_words) : '0;
        bank_enable[b] = lines[index] && !(row_half && index[3]);
      end
    end

    // the word and offset are summed while the row base is read
    assign bank_addr[b] = base + (word + offset);
  end

endmodule
