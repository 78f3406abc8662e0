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
