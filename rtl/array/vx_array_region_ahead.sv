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

`ifndef SYNTHESIS
  localparam int unsigned START_W = $bits(
      {row_block, half_block, first_bank, bank_index, bank_plane}
  );

  logic [START_W-1:0] start_next;
  logic [START_W-1:0] start_q;
  logic started;

  assign start_next = {row_block, half_block, first_bank, bank_index, bank_plane};
  assign start_q = {row_block_q, half_block_q, first_bank_q, bank_index_q, bank_plane_q};

  // the registers hold a computed start from the second cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  a_outputs_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> start_q == '0)
  else $error("vx_array_region_ahead: region start not zero in reset");

  a_start_registered :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> start_q == $past(start_next))
  else $error("vx_array_region_ahead: region start differs from the cycle before");

  // Reference row block from the flat row of the region's first line. Row r
  // of plane z is flat row z n_c' + r. A depth region names its plane group
  // in plane. The region is compared whether or not it is requested, so a
  // depth region past the last plane group is left out, because the start
  // takes only the low bits of its plane.
  localparam int unsigned DEPTH_PLANES = 8;
  localparam int unsigned ROW_BLOCK_ROWS = 16;
  localparam int unsigned ROW_BLOCK_W = FLAT_ROW_W - 4;

  int unsigned column_rows;
  logic legal_region;
  int unsigned expect_row_block;
  logic expect_half_block;

  always_comb begin
    int unsigned plane;
    int unsigned row;

    case (1'b1)
      plane_extra[0]: column_rows = 40;
      plane_extra[1]: column_rows = 48;
      plane_extra[2]: column_rows = 56;
      plane_extra[3]: column_rows = 64;
      default: column_rows = 32;
    endcase

    if (region.depth) begin
      plane = DEPTH_PLANES * region.plane;
      row   = 2 * region.group;
    end else if (region.column) begin
      plane = 32'(region.plane);
      row   = 8 * region.step;
    end else begin
      plane = 32'(region.plane);
      row   = ROW_BLOCK_ROWS * region.group;
    end

    legal_region = !region.depth || 32'(region.plane) < MAX_PLANES / DEPTH_PLANES;
    expect_row_block = (plane * column_rows + row) / ROW_BLOCK_ROWS;
    expect_half_block = !region.depth && (region.plane * column_rows) % ROW_BLOCK_ROWS != 0;
  end

  a_region_row_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && $past(legal_region) |-> row_block_q == $past(ROW_BLOCK_W'(expect_row_block))
      && half_block_q == $past(expect_half_block))
  else
    $error("vx_array_region_ahead: row block %0d, half %b, expected %0d, %b",
           $sampled(row_block_q), $sampled(half_block_q), $past(expect_row_block),
           $past(expect_half_block));
`endif

endmodule
