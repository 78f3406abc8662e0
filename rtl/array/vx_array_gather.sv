module vx_array_gather #(
    parameter int unsigned LANE_W = vx_pkg::LLR_W
) (
    input  logic                                                          column,
    input  logic                                                          depth,
    input  logic                                                          plane_pairs,
    input  logic [                    2:0]                                rotation,
    input  logic [  vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES-1:0][LANE_W-1:0] bank_word,
    output logic [vx_pkg::NUM_ENGINES-1:0][vx_pkg::LANES-1:0][LANE_W-1:0] engine_word
);

  import vx_pkg::*;

  logic [NUM_BANKS-1:0][LANES-1:0][LANE_W-1:0] tile;

  // undo the bank skew, a rotation by an even number of banks
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_rotate
    assign tile[k] = bank_word[4'(k)+{rotation, 1'b0}];
  end

  // A column engine takes lane e mod 8 of the eight words of its half. A
  // depth engine takes the same lane of the eight planes of its row, whose
  // words alternate between the two rows, and paired planes place plane k
  // at pair k div 2 of half k mod 2.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      localparam int unsigned COLUMN_WORD = (e / LANES) * LANES + i;
      localparam int unsigned DEPTH_WORD = 2 * i + e / LANES;
      localparam int unsigned PAIRED_WORD = 2 * (4 * (i % 2) + i / 2) + e / LANES;

      always_comb begin
        if (depth) begin
          engine_word[e][i] = plane_pairs ? tile[PAIRED_WORD][e%LANES] : tile[DEPTH_WORD][e%LANES];
        end else if (column) begin
          engine_word[e][i] = tile[COLUMN_WORD][e%LANES];
        end else begin
          engine_word[e][i] = tile[e][i];
        end
      end
    end
  end

endmodule
