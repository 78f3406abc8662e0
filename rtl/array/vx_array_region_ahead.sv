module vx_array_region_ahead (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  vx_pkg::region_t                               region,
    input  logic                                          plane_pairs,
    input  logic            [                   3:0]      plane_extra,
    output logic            [vx_pkg::FLAT_ROW_W-5:0]      row_block_q,
    output logic                                          half_block_q,
    output logic            [                   3:0]      first_bank_q,
    output logic            [ vx_pkg::NUM_BANKS-1:0][3:0] bank_index_q,
    output logic            [ vx_pkg::NUM_BANKS-1:0][2:0] bank_plane_q
);

  import vx_pkg::*;

  logic [FLAT_ROW_W-5:0] row_block;
  logic half_block;
  logic [3:0] first_bank;
  logic [NUM_BANKS-1:0][3:0] bank_index;
  logic [NUM_BANKS-1:0][2:0] bank_plane;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_block_q  <= '0;
      half_block_q <= 1'b0;
      first_bank_q <= '0;
      bank_index_q <= '0;
      bank_plane_q <= '0;
    end else begin
      row_block_q  <= row_block;
      half_block_q <= half_block;
      first_bank_q <= first_bank;
      bank_index_q <= bank_index;
      bank_plane_q <= bank_plane;
    end
  end

endmodule
