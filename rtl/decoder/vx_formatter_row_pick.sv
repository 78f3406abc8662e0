module vx_formatter_row_pick (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [vx_pkg::MAX_N-1:0] row_map,
    input  logic                             block_idle,
    input  vx_pkg::pos_t                     line_row,
    output vx_pkg::pos_t                     first_row,
    output vx_pkg::pos_t                     next_row,
    output logic                             next_found
);

  import vx_pkg::*;

  localparam int unsigned GROUP_ROWS = 16;
  localparam int unsigned NUM_GROUPS = MAX_N / GROUP_ROWS;
  localparam int unsigned GROUP_W = $clog2(NUM_GROUPS);
  localparam int unsigned INDEX_W = $clog2(GROUP_ROWS);

  typedef logic [GROUP_ROWS-1:0] group_bits_t;
  typedef logic [GROUP_W-1:0] group_t;

  // each bit is reduced on its own, so that no carry chain runs through the word
  function automatic group_bits_t lowest(group_bits_t bits);
    group_bits_t one_hot;
    for (int unsigned k = 0; k < GROUP_ROWS; k++) begin
      one_hot[k] = bits[k] && (bits & group_bits_t'((1 << k) - 1)) == '0;
    end
    return one_hot;
  endfunction

  function automatic logic [INDEX_W-1:0] one_hot_index(group_bits_t one_hot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int unsigned k = 0; k < GROUP_ROWS; k++) begin
      if (one_hot[k]) begin
        index = index | INDEX_W'(k);
      end
    end
    return index;
  endfunction

  function automatic group_bits_t groups_used(logic [MAX_N-1:0] rows);
    group_bits_t used;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      used[g] = rows[GROUP_ROWS*g+:GROUP_ROWS] != '0;
    end
    return used;
  endfunction

  function automatic group_bits_t group_rows(logic [MAX_N-1:0] rows, group_bits_t one_hot);
    group_bits_t bits;
    bits = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      bits = bits | (rows[GROUP_ROWS*g+:GROUP_ROWS] & {GROUP_ROWS{one_hot[g]}});
    end
    return bits;
  endfunction

  // first and second listed rows
  group_bits_t map_groups;
  group_bits_t first_group;
  group_bits_t second_group;
  group_bits_t first_bits;
  group_bits_t first_bit;
  group_bits_t first_rest;
  group_bits_t second_bits;

  always_comb begin
    map_groups = groups_used(row_map);
    first_group = lowest(map_groups);
    second_group = lowest(map_groups & ~first_group);
    first_bits = group_rows(row_map, first_group);
    second_bits = group_rows(row_map, second_group);
    first_bit = lowest(first_bits);
    first_rest = first_bits & ~first_bit;
  end

  assign first_row = {group_t'(one_hot_index(first_group)), one_hot_index(first_bit)};

  // rows still to come
  group_t line_group;
  logic [INDEX_W-1:0] line_index;
  logic [MAX_N-1:0] rows_left;
  group_bits_t left_group;
  group_bits_t left_bits;

  assign line_group = line_row[POS_W-1-:GROUP_W];
  assign line_index = line_row[INDEX_W-1:0];

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      for (int unsigned k = 0; k < GROUP_ROWS; k++) begin
        rows_left[GROUP_ROWS*g+k] = row_map[GROUP_ROWS*g+k]
            && (group_t'(g) > line_group || group_t'(g) == line_group && INDEX_W'(k) > line_index);
      end
    end
    left_group = lowest(groups_used(rows_left));
    left_bits  = group_rows(rows_left, left_group);
  end

  // group stage
  // Between blocks the stage holds the map without its first row, because
  // line 0 can end one cycle after the start beat, before the stage has seen
  // the row of that line. Later lines end at least two cycles apart.
  group_t group_q;
  group_bits_t bits_q;
  logic found_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
    end else if (block_idle) begin
      found_q <= first_rest != '0 || second_group != '0;
    end else begin
      found_q <= left_group != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!block_idle) begin
      group_q <= group_t'(one_hot_index(left_group));
      bits_q  <= left_bits;
    end else if (first_rest != '0) begin
      group_q <= group_t'(one_hot_index(first_group));
      bits_q  <= first_rest;
    end else begin
      group_q <= group_t'(one_hot_index(second_group));
      bits_q  <= second_bits;
    end
  end

  // row stage
  assign next_row   = {group_q, one_hot_index(lowest(bits_q))};
  assign next_found = found_q;

`ifndef SYNTHESIS
  function automatic int lowest_row(logic [MAX_N-1:0] rows);
    for (int r = 0; r < int'(MAX_N); r++) begin
      if (rows[r]) begin
        return r;
      end
    end
    return -1;
  endfunction

  logic [MAX_N-1:0] map_past;
  logic [MAX_N-1:0] left_past;
  logic [MAX_N-1:0] second_past;

  always_ff @(posedge clk) begin
    map_past  <= row_map;
    left_past <= rows_left;
  end

  assign second_past = map_past & ~(MAX_N'(1) << lowest_row(map_past));

  a_first_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_map != '0 |-> int'(first_row) == lowest_row(
      row_map
  ));

  // the group stage holds reset values in the first cycle after reset
  a_pick_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      block_idle
  ) && map_past != '0 |-> found_q == (second_past != '0) &&
      (!found_q || int'(next_row) == lowest_row(
      second_past
  )));

  a_pick_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      block_idle
  ) |-> found_q == (left_past != '0) && (!found_q || int'(next_row) == lowest_row(
      left_past
  )));
`endif

endmodule
