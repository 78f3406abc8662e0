module vx_formatter_peel (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  vx_pkg::code_e                                      row_code,
    input  vx_pkg::code_e                                      col_code,
    input  vx_pkg::short_t                                     col_short,
    input  vx_pkg::code_e                                      depth_code,
    input  vx_pkg::short_t                                     depth_short,
    input  logic                [        vx_pkg::MAX_3D_N-1:0] column_mask,
    input  logic                                               line_end,
    input  logic                                               line_end_first,
    input  vx_pkg::plane_t                                     line_end_plane,
    input  logic                [$clog2(vx_pkg::MAX_3D_N)-1:0] line_end_row,
    input  vx_pkg::flat_row_t                                  line_end_flat,
    input  logic                                               line_heavy,
    input  logic                [        vx_pkg::MAX_3D_N-1:0] line_erased,
    input  logic                                               block_final,
    output logic                                               checks_done,
    output logic                                               erasure_overload,
    output logic                [        vx_pkg::MAX_3D_N-1:0] dead_rows,
    output logic                [        vx_pkg::MAX_3D_N-1:0] dead_cols,
    output logic                [      vx_pkg::MAX_PLANES-1:0] dead_planes,
    output vx_pkg::line_count_t                                dead_row_count,
    output vx_pkg::line_count_t                                dead_col_count,
    output vx_pkg::line_count_t                                dead_depth_count
);

  import vx_pkg::*;

  localparam int unsigned LINES = MAX_3D_N;
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned COUNTER_W = 3;
  localparam int unsigned DISTANCE_W = 3;
  localparam int unsigned PRODUCT_W = 2 * DISTANCE_W;
  localparam int unsigned GROUP_LANES = 16;
  localparam int unsigned NUM_GROUPS = LINES / GROUP_LANES;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_LANES) + 1;
  localparam int unsigned TOTAL_W = $clog2(LINES) + 1;

  typedef logic [LINES-1:0][COUNTER_W-1:0] counters_t;
  typedef logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group_counts_t;
  typedef logic [LINE_W-1:0] line_t;

  // one counter per lane, saturating above every distance
  function automatic counters_t add_lanes(counters_t counters, logic [LINES-1:0] lanes);
    counters_t sums;
    for (int c = 0; c < LINES; c++) begin
      sums[c] = (lanes[c] && counters[c] != '1) ? counters[c] + 1'b1 : counters[c];
    end
    return sums;
  endfunction

  // lanes whose counter reaches the distance with this addition
  function automatic logic [LINES-1:0] reached(counters_t counters, logic [LINES-1:0] lanes,
                                               logic [DISTANCE_W-1:0] distance);
    logic [LINES-1:0] crossing;
    for (int c = 0; c < LINES; c++) begin
      crossing[c] = lanes[c] && COUNTER_W'(counters[c] + 1'b1) == COUNTER_W'(distance);
    end
    return crossing;
  endfunction

  function automatic logic [LINES-1:0] at_least(counters_t counters,
                                                logic [DISTANCE_W-1:0] distance);
    logic [LINES-1:0] over;
    for (int c = 0; c < LINES; c++) begin
      over[c] = counters[c] >= COUNTER_W'(distance);
    end
    return over;
  endfunction

  // The distances, their products and the block size are registered, so
  // that the logic behind them does not start at the descriptor. They are
  // first read at the end of the first line.
  logic [DISTANCE_W-1:0] row_distance_q;
  logic [DISTANCE_W-1:0] col_distance_q;
  logic [DISTANCE_W-1:0] depth_distance_q;
  logic [PRODUCT_W-1:0] dead_rows_needed_q;
  logic [PRODUCT_W-1:0] dead_cols_needed_q;
  logic [PRODUCT_W-1:0] dead_depth_needed_q;
  line_t last_row_q;
  flat_row_t last_flat_q;

  always_ff @(posedge clk) begin
    row_distance_q <= DISTANCE_W'(code_d(row_code));
    col_distance_q <= DISTANCE_W'(code_d(col_code));
    depth_distance_q <= DISTANCE_W'(code_d(depth_code));
    dead_rows_needed_q <= PRODUCT_W'(code_d(col_code) * code_d(depth_code));
    dead_cols_needed_q <= PRODUCT_W'(code_d(row_code) * code_d(depth_code));
    dead_depth_needed_q <= PRODUCT_W'(code_d(row_code) * code_d(col_code));
    last_row_q <= LINE_W'(line_n(col_code, col_short) - 1);
    last_flat_q <= FLAT_ROW_W'(line_n(col_code, col_short) * line_n(depth_code, depth_short) - 1);
  end

  // pass position
  logic pass_read_q;
  plane_t pass_plane_q;
  line_t pass_row_q;
  flat_row_t pass_flat_q;

  // erasures of every line, read back by the dead row pass
  logic mask_write;
  logic [LINES-1:0] line_mask;
  logic [LINES-1:0] mask_rdata;

  assign mask_write = line_end;
  assign line_mask  = line_erased & column_mask;

  vx_ram_sp #(
      .DEPTH(MAX_FLAT_ROWS),
      .WIDTH(LINES)
  ) u_masks (
      .clk(clk),
      .enable(mask_write || pass_read_q),
      .write(mask_write),
      .addr(mask_write ? line_end_flat : pass_flat_q),
      .wdata(line_mask),
      .rdata(mask_rdata)
  );

  // erasures in heavy rows, h of every column (z, c) and depth line (r, c)
  logic heavy_read;
  logic heavy_add_q;
  plane_t heavy_plane_q;
  line_t heavy_row_q;
  logic [LINES-1:0] heavy_lanes_q;
  counters_t column_heavy;
  counters_t depth_heavy;
  counters_t column_heavy_new;
  counters_t depth_heavy_new;

  assign heavy_read = line_end && line_heavy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heavy_add_q <= 1'b0;
    end else begin
      heavy_add_q <= heavy_read;
    end
  end

  always_ff @(posedge clk) begin
    if (heavy_read) begin
      heavy_plane_q <= line_end_plane;
      heavy_row_q   <= line_end_row;
      heavy_lanes_q <= line_mask;
    end
  end

  assign column_heavy_new = add_lanes(column_heavy, heavy_lanes_q);
  assign depth_heavy_new  = add_lanes(depth_heavy, heavy_lanes_q);

  vx_formatter_rmw_file #(
      .DEPTH(LINES),
      .WIDTH(LINES * COUNTER_W)
  ) u_column_heavy (
      .clk(clk),
      .rst_n(rst_n),
      .clear(line_end && line_end_first),
      .read_valid(heavy_read || pass_read_q),
      .read_addr(heavy_read ? line_t'(line_end_plane) : line_t'(pass_plane_q)),
      .read_data(column_heavy),
      .write_valid(heavy_add_q),
      .write_addr(line_t'(heavy_plane_q)),
      .write_data(column_heavy_new)
  );

  vx_formatter_rmw_file #(
      .DEPTH(LINES),
      .WIDTH(LINES * COUNTER_W)
  ) u_depth_heavy (
      .clk(clk),
      .rst_n(rst_n),
      .clear(line_end && line_end_first),
      .read_valid(heavy_read || pass_read_q),
      .read_addr(heavy_read ? line_end_row : pass_row_q),
      .read_data(depth_heavy),
      .write_valid(heavy_add_q),
      .write_addr(heavy_row_q),
      .write_data(depth_heavy_new)
  );

  // stuck lines
  logic stuck_valid_q;
  logic [LINES-1:0] stuck_cols_new_q;
  logic [LINES-1:0] stuck_depth_new_q;
  line_count_t stuck_cols_q;
  line_count_t stuck_depth_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stuck_valid_q <= 1'b0;
    end else begin
      stuck_valid_q <= heavy_add_q;
    end
  end

  logic [TOTAL_W-1:0] stuck_cols_added;
  logic [TOTAL_W-1:0] stuck_depth_added;
  group_counts_t stuck_cols_groups;
  group_counts_t stuck_depth_groups;

  vx_formatter_line_count #(
      .LINES      (LINES),
      .TOTAL_W    (TOTAL_W),
      .GROUP_LANES(GROUP_LANES)
  ) u_stuck_cols_count (
      .lanes     (stuck_cols_new_q),
      .groups    (stuck_cols_groups),
      .sum_groups(stuck_cols_groups),
      .total     (stuck_cols_added)
  );

  vx_formatter_line_count #(
      .LINES      (LINES),
      .TOTAL_W    (TOTAL_W),
      .GROUP_LANES(GROUP_LANES)
  ) u_stuck_depth_count (
      .lanes     (stuck_depth_new_q),
      .groups    (stuck_depth_groups),
      .sum_groups(stuck_depth_groups),
      .total     (stuck_depth_added)
  );

  always_ff @(posedge clk) begin
    if (heavy_add_q) begin
      stuck_cols_new_q  <= reached(column_heavy, heavy_lanes_q, col_distance_q);
      stuck_depth_new_q <= reached(depth_heavy, heavy_lanes_q, depth_distance_q);
    end

    if (line_end && line_end_first) begin
      stuck_cols_q  <= '0;
      stuck_depth_q <= '0;
    end else if (stuck_valid_q) begin
      stuck_cols_q  <= stuck_cols_q + LINE_COUNT_W'(stuck_cols_added);
      stuck_depth_q <= stuck_depth_q + LINE_COUNT_W'(stuck_depth_added);
    end
  end

  // block results
  // Fewer than d_r stuck columns or fewer than d_r stuck depth lines leave
  // no row dead, so the pass runs only with both and every other block
  // keeps the short finish of a 2D block.
  logic count_q;
  logic sum_q;
  logic done_q;
  logic pass_needed;
  logic pass_start;
  logic judge_q;

  assign pass_needed = stuck_cols_q >= LINE_COUNT_W'(row_distance_q)
      && stuck_depth_q >= LINE_COUNT_W'(row_distance_q);
  assign pass_start = sum_q && pass_needed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 1'b0;
      sum_q   <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      count_q <= block_final;
      sum_q   <= count_q;
      done_q  <= (sum_q && !pass_start) || judge_q;
    end
  end

  // dead row pass over the flat rows
  logic pass_last;
  logic count_valid_q;
  logic count_last_q;
  plane_t count_plane_q;
  line_t count_row_q;
  group_counts_t dead_group;
  group_counts_t dead_group_q;
  logic [LINES-1:0] sum_mask_q;
  logic sum_valid_q;
  logic sum_last_q;
  plane_t sum_plane_q;
  line_t sum_row_q;
  logic row_dead;

  assign pass_last = pass_flat_q == last_flat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_read_q   <= 1'b0;
      count_valid_q <= 1'b0;
      sum_valid_q   <= 1'b0;
    end else begin
      if (pass_start) begin
        pass_read_q <= 1'b1;
      end else if (pass_read_q && pass_last) begin
        pass_read_q <= 1'b0;
      end
      count_valid_q <= pass_read_q;
      sum_valid_q   <= count_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_plane_q <= '0;
      pass_row_q   <= '0;
      pass_flat_q  <= '0;
    end else if (pass_read_q) begin
      pass_flat_q <= pass_flat_q + 1'b1;
      if (pass_row_q == last_row_q) begin
        pass_row_q   <= '0;
        pass_plane_q <= pass_plane_q + 1'b1;
      end else begin
        pass_row_q <= pass_row_q + 1'b1;
      end
    end

    if (pass_read_q) begin
      count_plane_q <= pass_plane_q;
      count_row_q   <= pass_row_q;
      count_last_q  <= pass_last;
    end

    if (count_valid_q) begin
      dead_group_q <= dead_group;
      sum_mask_q <= mask_rdata;
      sum_plane_q <= count_plane_q;
      sum_row_q <= count_row_q;
      sum_last_q <= count_last_q;
    end
  end

  // a row is dead with d_r erasures whose column and depth line are both stuck
  logic [  LINES-1:0] stuck_col_map;
  logic [  LINES-1:0] stuck_depth_map;
  logic [TOTAL_W-1:0] dead_total;

  assign stuck_col_map   = at_least(column_heavy, col_distance_q);
  assign stuck_depth_map = at_least(depth_heavy, depth_distance_q);

  vx_formatter_line_count #(
      .LINES      (LINES),
      .TOTAL_W    (TOTAL_W),
      .GROUP_LANES(GROUP_LANES)
  ) u_dead_count (
      .lanes     (mask_rdata & stuck_col_map & stuck_depth_map),
      .groups    (dead_group),
      .sum_groups(dead_group_q),
      .total     (dead_total)
  );

  assign row_dead = sum_valid_q && dead_total >= TOTAL_W'(row_distance_q);

  // erasures in dead rows, e of every column and depth line
  logic dead_add_q;
  logic add_last_q;
  plane_t dead_plane_q;
  line_t dead_row_q;
  logic [LINES-1:0] dead_lanes_q;
  counters_t column_dead;
  counters_t depth_dead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_add_q <= 1'b0;
      add_last_q <= 1'b0;
    end else begin
      dead_add_q <= row_dead;
      add_last_q <= sum_valid_q && sum_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (row_dead) begin
      dead_plane_q <= sum_plane_q;
      dead_row_q   <= sum_row_q;
      dead_lanes_q <= sum_mask_q;
    end
  end

  vx_formatter_rmw_file #(
      .DEPTH(LINES),
      .WIDTH(LINES * COUNTER_W)
  ) u_column_dead (
      .clk(clk),
      .rst_n(rst_n),
      .clear(pass_start),
      .read_valid(row_dead),
      .read_addr(line_t'(sum_plane_q)),
      .read_data(column_dead),
      .write_valid(dead_add_q),
      .write_addr(line_t'(dead_plane_q)),
      .write_data(add_lanes(column_dead, dead_lanes_q))
  );

  vx_formatter_rmw_file #(
      .DEPTH(LINES),
      .WIDTH(LINES * COUNTER_W)
  ) u_depth_dead (
      .clk(clk),
      .rst_n(rst_n),
      .clear(pass_start),
      .read_valid(row_dead),
      .read_addr(sum_row_q),
      .read_data(depth_dead),
      .write_valid(dead_add_q),
      .write_addr(dead_row_q),
      .write_data(add_lanes(depth_dead, dead_lanes_q))
  );

  // dead lines
  logic tally_valid_q;
  logic tally_last_q;
  plane_t tally_plane_q;
  logic [LINES-1:0] dead_cols_new_q;
  logic [LINES-1:0] dead_depth_new_q;
  line_count_t dead_rows_q;
  line_count_t dead_cols_q;
  line_count_t dead_depth_q;
  logic [LINES-1:0] dead_row_map_q;
  logic [LINES-1:0] dead_col_map_q;
  logic [MAX_PLANES-1:0] dead_planes_q;
  logic overload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tally_valid_q <= 1'b0;
      tally_last_q <= 1'b0;
      judge_q <= 1'b0;
    end else begin
      tally_valid_q <= dead_add_q;
      tally_last_q <= add_last_q;
      judge_q <= tally_last_q;
    end
  end

  logic [TOTAL_W-1:0] dead_cols_added;
  logic [TOTAL_W-1:0] dead_depth_added;
  group_counts_t dead_cols_groups;
  group_counts_t dead_depth_groups;

  vx_formatter_line_count #(
      .LINES      (LINES),
      .TOTAL_W    (TOTAL_W),
      .GROUP_LANES(GROUP_LANES)
  ) u_dead_cols_count (
      .lanes     (dead_cols_new_q),
      .groups    (dead_cols_groups),
      .sum_groups(dead_cols_groups),
      .total     (dead_cols_added)
  );

  vx_formatter_line_count #(
      .LINES      (LINES),
      .TOTAL_W    (TOTAL_W),
      .GROUP_LANES(GROUP_LANES)
  ) u_dead_depth_count (
      .lanes     (dead_depth_new_q),
      .groups    (dead_depth_groups),
      .sum_groups(dead_depth_groups),
      .total     (dead_depth_added)
  );

  always_ff @(posedge clk) begin
    if (dead_add_q) begin
      dead_cols_new_q <= reached(column_dead, dead_lanes_q, col_distance_q);
      dead_depth_new_q <= reached(depth_dead, dead_lanes_q, depth_distance_q);
      tally_plane_q <= dead_plane_q;
    end

    if (block_final || pass_start) begin
      dead_rows_q <= '0;
      dead_cols_q <= '0;
      dead_depth_q <= '0;
      dead_row_map_q <= '0;
      dead_col_map_q <= '0;
      dead_planes_q <= '0;
    end else begin
      if (row_dead) begin
        dead_rows_q <= dead_rows_q + 1'b1;
        dead_row_map_q[sum_row_q] <= 1'b1;
        dead_planes_q[sum_plane_q] <= 1'b1;
      end
      if (tally_valid_q) begin
        dead_cols_q <= dead_cols_q + LINE_COUNT_W'(dead_cols_added);
        dead_depth_q <= dead_depth_q + LINE_COUNT_W'(dead_depth_added);
        dead_col_map_q <= dead_col_map_q | dead_cols_new_q;
        if (dead_cols_new_q != '0) begin
          dead_planes_q[tally_plane_q] <= 1'b1;
        end
      end
    end

    if (block_final) begin
      overload_q <= 1'b0;
    end else if (judge_q) begin
      overload_q <= dead_rows_q >= LINE_COUNT_W'(dead_rows_needed_q)
          && dead_cols_q >= LINE_COUNT_W'(dead_cols_needed_q)
          && dead_depth_q >= LINE_COUNT_W'(dead_depth_needed_q);
    end
  end

  assign checks_done = done_q;
  assign erasure_overload = overload_q;
  assign dead_rows = dead_row_map_q;
  assign dead_cols = dead_col_map_q;
  assign dead_planes = dead_planes_q;
  assign dead_row_count = dead_rows_q;
  assign dead_col_count = dead_cols_q;
  assign dead_depth_count = dead_depth_q;

`ifndef SYNTHESIS
  a_no_line_while_finishing :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q || sum_q || done_q || pass_read_q || count_valid_q || sum_valid_q || dead_add_q
      || tally_valid_q || tally_last_q || judge_q |-> !line_end);

  a_mask_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(mask_write && pass_read_q));

  a_heavy_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(heavy_read && pass_read_q));

  a_pass_covers_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_read_q |-> 32'(pass_flat_q) == 32'(pass_plane_q) * (32'(last_row_q) + 1)
      + 32'(pass_row_q));

  a_pass_ends_in_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_read_q && pass_last |=> !pass_read_q ##5 checks_done);

  a_done_without_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_q && !pass_needed |=> checks_done && !erasure_overload && dead_row_count == '0);

  a_pass_only_with_stuck_lines :
  assert property (@(posedge clk) disable iff (!rst_n) pass_read_q |-> pass_needed);

  a_distances_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_end || block_final |-> 32'(row_distance_q) == code_d(
      row_code
  ) && 32'(col_distance_q) == code_d(
      col_code
  ) && 32'(depth_distance_q) == code_d(
      depth_code
  ) && 32'(last_flat_q) + 1 == line_n(
      col_code, col_short
  ) * line_n(
      depth_code, depth_short
  ));

  a_overload_has_dead_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      checks_done && erasure_overload |-> $countones(
      dead_row_map_q
  ) > 0 && $countones(
      dead_col_map_q
  ) > 0 && dead_planes_q != '0);

  a_dead_cols_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      checks_done |-> (dead_col_map_q & ~column_mask) == '0);
`endif

endmodule
