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
  logic odd_line_plane;
  logic started;

  assign start_next = {row_block, half_block, first_bank, bank_index, bank_plane};
  assign start_q = {row_block_q, half_block_q, first_bank_q, bank_index_q, bank_plane_q};
  assign odd_line_plane = !region.depth && region.plane[0];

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

  // region start
  a_first_bank_even :
  assert property (@(posedge clk) disable iff (!rst_n) !first_bank_q[0])
  else $error("vx_array_region_ahead: first bank %0d is odd", $sampled(first_bank_q));

  a_first_word_index :
  assert property (@(posedge clk) disable iff (!rst_n) bank_index_q[first_bank_q] == '0)
  else
    $error(
        "vx_array_region_ahead: first bank %0d holds word %0d",
        $sampled(
            first_bank_q
        ),
        $sampled(
            bank_index_q[first_bank_q]
        )
    );

  a_half_block_odd_plane :
  assert property (@(posedge clk) disable iff (!rst_n) half_block_q |-> $past(odd_line_plane))
  else $error("vx_array_region_ahead: half block on a depth region or an even plane");

  // every plane of a depth region takes exactly two banks
  for (genvar p = 0; p < 8; p++) begin : g_plane_check
    logic [NUM_BANKS-1:0] plane_banks;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      assign plane_banks[b] = bank_plane_q[b] == 3'(p);
    end

    a_plane_two_banks :
    assert property (@(posedge clk) disable iff (!rst_n) started |-> $countones(plane_banks) == 2)
    else $error("vx_array_region_ahead: plane %0d takes banks %b", p, $sampled(plane_banks));
  end
`endif

endmodule
