module vx_array_scatter #(
    parameter int unsigned LANE_W = vx_pkg::LLR_W
) (
    input  logic                                                          column,
    input  logic                                                          depth,
    input  logic                                                          plane_pairs,
    input  logic [                    2:0]                                rotation,
    input  logic [vx_pkg::NUM_ENGINES-1:0][vx_pkg::LANES-1:0][LANE_W-1:0] engine_word,
    output logic [  vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES-1:0][LANE_W-1:0] bank_word
);

  import vx_pkg::*;

  logic [NUM_BANKS-1:0][LANES-1:0][LANE_W-1:0] tile;

  // transpose each 8 by 8 half of a column region, or the planes of a depth region
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_tile
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      localparam int unsigned COLUMN_ENGINE = (k / LANES) * LANES + l;
      localparam int unsigned DEPTH_ENGINE = (k % 2) * LANES + l;
      localparam int unsigned DEPTH_LANE = k / 2;
      localparam int unsigned PAIRED_LANE = 2 * ((k / 2) % 4) + k / 8;

      always_comb begin
        if (depth) begin
          tile[k][l] = plane_pairs ?
              engine_word[DEPTH_ENGINE][PAIRED_LANE] : engine_word[DEPTH_ENGINE][DEPTH_LANE];
        end else if (column) begin
          tile[k][l] = engine_word[COLUMN_ENGINE][k%LANES];
        end else begin
          tile[k][l] = engine_word[k][l];
        end
      end
    end
  end

  // apply the bank skew
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rotate
    assign bank_word[b] = tile[4'(b)-{rotation, 1'b0}];
  end

endmodule
