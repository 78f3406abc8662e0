module vx_array_gather #(
    parameter int unsigned LANE_W = vx_pkg::LLR_W
) (
    input  logic                                                          column,
    input  logic                                                          swap,
    input  logic [  vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES-1:0][LANE_W-1:0] bank_word,
    output logic [vx_pkg::NUM_ENGINES-1:0][vx_pkg::LANES-1:0][LANE_W-1:0] engine_word
);

  import vx_pkg::*;

  localparam int unsigned HALF = NUM_BANKS / 2;

  logic [NUM_BANKS-1:0][LANES-1:0][LANE_W-1:0] tile;

  // undo the bank skew, which is a swap of the two bank halves on odd steps
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_rotate
    assign tile[k] = swap ? bank_word[k^HALF] : bank_word[k];
  end

  // a column engine takes lane e mod 8 of the eight words of its half
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      assign engine_word[e][i] = column ? tile[(e/LANES)*LANES+i][e%LANES] : tile[e][i];
    end
  end

endmodule
