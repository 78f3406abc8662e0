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

  localparam int unsigned PLANE_ROWS_W = PLANE_W + 3;
  localparam int unsigned ROW_BLOCK_W = FLAT_ROW_W - 4;

  // Columns of a 3D block are 32 to 64 rows long (4 to 8 words), and a 2D
  // block has plane 0, so z n_c'/8 is 4z plus z, 2z, 3z or 4z as the
  // one-hot plane_extra selects (none for 4 words).
  function automatic logic [PLANE_ROWS_W-1:0] plane_multiple(plane_t plane, logic [3:0] extra);
    logic [PLANE_ROWS_W-1:0] single;
    logic [PLANE_ROWS_W-1:0] triple;
    logic [PLANE_ROWS_W-1:0] added;
    single = PLANE_ROWS_W'(plane);
    triple = single + (single << 1);
    added = (extra[0] ? single : '0) | (extra[1] ? single << 1 : '0) | (extra[2] ? triple : '0)
        | (extra[3] ? single << 2 : '0);
    return (single << 2) + added;
  endfunction

  // first flat row of the region, in units of eight rows
  logic       [PLANE_ROWS_W-1:0] line_plane_rows;
  logic       [PLANE_ROWS_W-1:0] depth_plane_rows;
  logic       [PLANE_ROWS_W-1:0] plane_rows;
  logic       [PLANE_ROWS_W-1:0] region_rows;
  logic       [ ROW_BLOCK_W-1:0] row_block;
  bank_addr_t                    base;

  // both products are formed before the region kind selects one, because
  // the kind reaches every bank
  assign line_plane_rows = plane_multiple(region.plane, plane_extra);
  assign depth_plane_rows = plane_multiple(plane_t'(region.plane[2:0]), plane_extra) << 3;
  assign plane_rows = region.depth ? depth_plane_rows : line_plane_rows;

  always_comb begin
    if (region.depth) begin
      region_rows = plane_rows + PLANE_ROWS_W'({region.group[4:3], 1'b0});
    end else if (region.column) begin
      region_rows = plane_rows + PLANE_ROWS_W'(region.step);
    end else begin
      region_rows = plane_rows + PLANE_ROWS_W'({region.group, 1'b0});
    end
  end

  assign row_block = ROW_BLOCK_W'(region_rows >> 1);

  // The words ahead of the row block come from per-block registers of the
  // row shape, sixteen blocks at a time and then single blocks.
  assign base = row_base[row_block[3:0]] + block_base[row_block[ROW_BLOCK_W-1:4]];

  // Bank of the first word of the region, in steps of two banks. Row and
  // column regions start at flat row z n_c', which is 8 mod 16 on odd planes
  // of paired planes. A depth region starts at plane 8t, whose rotation is
  // 8t mod 16 with paired planes and 0 otherwise.
  logic [3:0] first_bank;
  logic [3:0] rotation_psi;

  assign rotation_psi = plane_pairs ? {region.plane[3:1], 1'b0} : {region.plane[2:0], 1'b0};

  always_comb begin
    if (region.depth) begin
      first_bank = {region.group[2:0], 1'b0}
          + {region.step[0] ^ (region.plane[0] & plane_pairs), 3'b000};
    end else begin
      first_bank = rotation_psi + {region.step[0] ^ plane_rows[0], 3'b000};
    end
  end

  assign rotation = first_bank[3:1];

  // Half-empty last groups leave eight banks unrequested, because the words
  // past the block alias live words.
  logic row_half;
  logic column_half;

  assign row_half    = region.group == row_half_group;
  assign column_half = region.group == column_half_group;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [3:0] index;
    logic [2:0] depth_plane;
    bank_addr_t word;
    bank_addr_t offset;

    // place of the bank's word in the region
    assign index = 4'(b) - first_bank;
    assign depth_plane = plane_pairs ? {index[2:1], index[3]} : index[3:1];

    always_comb begin
      if (region.depth) begin
        word = BANK_ADDR_W'(region.step);
        offset = depth_offset[depth_plane][region.group[2]];
        bank_enable[b] = 1'b1;
      end else if (region.column) begin
        word = BANK_ADDR_W'({region.group, index[3]});
        offset = '0;
        bank_enable[b] = !(column_half && index[3]);
      end else begin
        // rows 8 to 15 of a region on an odd plane lie in the next row block
        word = BANK_ADDR_W'(region.step);
        offset = plane_rows[0] && index[3] ? BANK_ADDR_W'(row_words) : '0;
        bank_enable[b] = lines[index] && !(row_half && index[3]);
      end
    end

    // the word and offset are summed while the row base is read
    assign bank_addr[b] = base + (word + offset);
  end

endmodule
