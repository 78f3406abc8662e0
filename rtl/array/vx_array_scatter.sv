module vx_array_scatter #(
    parameter int unsigned LANE_W = vx_pkg::LLR_W
) (
    input  logic                                                          column,
    input  logic                                                          swap,
    input  logic [vx_pkg::NUM_ENGINES-1:0][vx_pkg::LANES-1:0][LANE_W-1:0] engine_word,
    output logic [  vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES-1:0][LANE_W-1:0] bank_word
);

  import vx_pkg::*;

  localparam int unsigned HALF = NUM_BANKS / 2;

  logic [NUM_BANKS-1:0][LANES-1:0][LANE_W-1:0] tile;

  // transpose each 8 by 8 half of a column region
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_tile
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign tile[k][l] = column ? engine_word[(k/LANES)*LANES+l][k%LANES] : engine_word[k][l];
    end
  end

  // apply the bank skew
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rotate
    assign bank_word[b] = swap ? tile[b^HALF] : tile[b];
  end

endmodule
