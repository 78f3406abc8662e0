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
