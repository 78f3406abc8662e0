module vx_output_row_seek (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             load,
    input  logic         [vx_pkg::MAX_N-1:0] row_map,
    input  logic                             take,
    input  vx_pkg::pos_t                     last_row,
    output vx_pkg::pos_t                     next_row,
    output logic                             more_rows
);

  import vx_pkg::*;

  localparam int unsigned GROUP_ROWS = 16;
  localparam int unsigned ROW_GROUPS = MAX_N / GROUP_ROWS;
  localparam int unsigned GROUP_W = $clog2(ROW_GROUPS);
  localparam int unsigned GROUP_ROW_W = $clog2(GROUP_ROWS);

  if (GROUP_W + GROUP_ROW_W != POS_W) begin : g_group_check
    $error("vx_output_row_seek: row groups do not split a row number");
  end

  logic [MAX_N-1:0] pending_q;

  // next listed row
  // The rows still to come are searched by their group of 16 first and then
  // within that group, so that the search fits the cycle in which a row's
  // last read is issued.
  logic [ROW_GROUPS-1:0] group_pending;
  logic [GROUP_W-1:0] next_group;
  logic [GROUP_ROWS-1:0] group_rows;
  logic [GROUP_ROW_W-1:0] next_group_row;

  always_comb begin
    for (int unsigned g = 0; g < ROW_GROUPS; g++) begin
      group_pending[g] = |pending_q[GROUP_ROWS*g+:GROUP_ROWS];
    end
    next_group = '0;
    for (int g = ROW_GROUPS - 1; g >= 0; g--) begin
      if (group_pending[g]) next_group = GROUP_W'(g);
    end
    group_rows = pending_q[GROUP_ROWS*next_group+:GROUP_ROWS];
    next_group_row = '0;
    for (int r = GROUP_ROWS - 1; r >= 0; r--) begin
      if (group_rows[r]) next_group_row = GROUP_ROW_W'(r);
    end
  end

  assign next_row  = {next_group, next_group_row};
  assign more_rows = |group_pending && next_row <= last_row;

  // The map is loaded in every idle cycle of the unit, not only at a start,
  // to keep unload_ready off the enables of its flops.
  always_ff @(posedge clk) begin
    if (load) begin
      pending_q <= row_map;
    end else if (take) begin
      pending_q[next_row] <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  a_take_not_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && load));

  a_next_is_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      |pending_q |-> pending_q[next_row] && (pending_q & ((MAX_N'(1) << next_row) - 1'b1)) == '0)
  else $error("vx_output_row_seek: row %0d is not the first listed row", next_row);
`endif

endmodule
