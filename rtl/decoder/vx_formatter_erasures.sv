module vx_formatter_erasures (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  vx_pkg::code_e                             row_code,
    input  vx_pkg::code_e                             col_code,
    input  logic                                      row_only,
    input  logic                                      depth_en,
    input  logic          [        vx_pkg::MAX_N-1:0] row_list,
    input  logic                                      beat_valid,
    input  logic          [                      3:0] beat_index,
    input  logic                                      beat_line_first,
    input  logic          [                     15:0] beat_erased,
    input  logic                                      line_end,
    input  logic                                      line_end_first,
    input  vx_pkg::pos_t                              line_end_row,
    input  logic                                      block_step_valid,
    input  logic                                      block_step_first,
    input  logic                                      block_final,
    input  logic          [        vx_pkg::MAX_N-1:0] row_mask,
    input  logic          [        vx_pkg::MAX_N-1:0] column_mask,
    input  vx_pkg::pos_t                              last_row,
    output logic                                      line_end_heavy,
    output logic          [     vx_pkg::MAX_3D_N-1:0] line_end_erased,
    output logic                                      checks_done,
    output logic          [vx_pkg::BLOCK_COUNT_W-1:0] erasure_count,
    output logic                                      erasure_overload,
    output logic          [        vx_pkg::MAX_N-1:0] dead_rows,
    output logic          [        vx_pkg::MAX_N-1:0] dead_cols
);

  import vx_pkg::*;

  localparam int unsigned LANES_IN = 16;
  localparam int unsigned LANE_COUNT_W = 5;
  localparam int unsigned HEAVY_W = 3;
  localparam int unsigned GROUP_COUNT_W = 5;
  localparam int unsigned NUM_GROUPS = MAX_N / LANES_IN;

  // The distances are registered, so that the logic behind them does not
  // start at the descriptor. They are first read at the end of the first
  // line, at least four cycles after the codes change.
  logic [COUNT_W-1:0] row_distance_q;
  logic [HEAVY_W-1:0] col_distance_q;

  always_ff @(posedge clk) begin
    row_distance_q <= COUNT_W'(code_d(row_code));
    col_distance_q <= HEAVY_W'(code_d(col_code));
  end

  // column side
  // A row-only block has no stuck or dead columns, and its lines leave the
  // erasure bitmap, h(c), the stuck columns and the mask RAM alone. The
  // enables take row_only from the descriptor register of the block, away
  // from the stream inputs.
  logic bitmap_write;
  logic heavy_write;
  logic stuck_write;
  logic group_write;

  // erasure counts of the line
  logic [LANE_COUNT_W-1:0] beat_erasures;
  logic [COUNT_W-1:0] line_erasures_q;
  logic [LANE_COUNT_W-1:0] beat_erasures_q;
  logic [MAX_N-1:0] line_bitmap_q;

  always_comb begin
    beat_erasures = '0;
    for (int k = 0; k < LANES_IN; k++) begin
      beat_erasures = beat_erasures + LANE_COUNT_W'(beat_erased[k]);
    end
  end

  assign bitmap_write = beat_valid && !row_only;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      line_erasures_q <= COUNT_W'(beat_erasures) + (beat_line_first ? '0 : line_erasures_q);
      beat_erasures_q <= beat_erasures;
    end
    if (bitmap_write) begin
      line_bitmap_q[beat_index*LANES_IN+:LANES_IN] <= beat_erased;
    end
  end

  // heavy rows and the block count
  logic line_heavy;
  logic [MAX_N-1:0] heavy_rows_q;
  logic [MAX_N-1:0][HEAVY_W-1:0] heavy_count_q;
  logic [BLOCK_COUNT_W-1:0] block_erasures_q;

  assign line_heavy  = line_erasures_q >= row_distance_q;
  assign heavy_write = line_end && !row_only;

  always_ff @(posedge clk) begin
    if (line_end) begin
      heavy_rows_q[line_end_row] <= line_heavy;
    end
    if (block_step_valid) begin
      block_erasures_q <= BLOCK_COUNT_W'(beat_erasures_q)
          + (block_step_first ? '0 : block_erasures_q);
    end
  end

  // h(c) counts erasures of heavy rows only and saturates above every distance
  for (genvar c = 0; c < MAX_N; c++) begin : g_heavy
    logic [HEAVY_W-1:0] base;
    logic add;

    assign base = line_end_first ? '0 : heavy_count_q[c];
    assign add  = line_heavy && line_bitmap_q[c] && column_mask[c];

    always_ff @(posedge clk) begin
      if (heavy_write) begin
        heavy_count_q[c] <= (add && base != '1) ? base + 1'b1 : base;
      end
    end
  end

  // block results
  logic count_q;
  logic sum_q;
  logic done_q;
  logic pass_start;
  logic column_sum_q;
  logic pass_read_q;
  pos_t pass_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 1'b0;
      sum_q   <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      count_q <= block_final;
      sum_q   <= count_q;
      done_q  <= (sum_q && !pass_start) || column_sum_q;
    end
  end

  logic [MAX_N-1:0] stuck_q;
  logic [MAX_N-1:0] heavy_out_q;
  logic [MAX_N-1:0] dead_q;
  logic [BLOCK_COUNT_W-1:0] erasure_count_q;

  assign stuck_write = block_final && !row_only;

  always_ff @(posedge clk) begin
    if (stuck_write) begin
      for (int c = 0; c < MAX_N; c++) begin
        stuck_q[c] <= column_mask[c] && heavy_count_q[c] >= col_distance_q;
      end
    end
    if (block_final) begin
      heavy_out_q <= heavy_rows_q & row_mask;
      erasure_count_q <= block_erasures_q;
    end
  end

  // line counts in two steps, groups of one input beat and then their sum
  typedef logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group_counts_t;

  // stuck column count
  group_counts_t group_count;
  group_counts_t group_count_q;
  logic [COUNT_W-1:0] stuck_total;
  logic pass_needed;

  vx_formatter_line_count #(
      .LINES      (MAX_N),
      .TOTAL_W    (COUNT_W),
      .GROUP_LANES(LANES_IN)
  ) u_stuck_count (
      .lanes     (stuck_q),
      .groups    (group_count),
      .sum_groups(group_count_q),
      .total     (stuck_total)
  );

  // A row-only block has no column code to resolve its erasures, so it never
  // runs the pass and its dead rows are the heavy listed rows. A 3D block
  // takes its verdict from the 3D pass instead.
  assign pass_needed = !row_only && !depth_en && stuck_total >= row_distance_q;

  assign group_write = count_q && !row_only;

  always_ff @(posedge clk) begin
    if (group_write) begin
      group_count_q <= group_count;
    end
  end

  // erasure masks of heavy lines, read back by the dead row pass
  logic mask_enable;
  logic mask_write;
  pos_t mask_addr;
  logic [MAX_N-1:0] mask_rdata;

  assign mask_write  = heavy_write && line_heavy;
  assign mask_enable = mask_write || (pass_read_q && heavy_out_q[pass_row_q]);
  assign mask_addr   = mask_write ? line_end_row : pass_row_q;

  vx_ram_sp #(
      .DEPTH(MAX_N),
      .WIDTH(MAX_N)
  ) u_masks (
      .clk(clk),
      .enable(mask_enable),
      .write(mask_write),
      .addr(mask_addr),
      .wdata(line_bitmap_q),
      .rdata(mask_rdata)
  );

  // dead row pass
  // Fewer than d_r stuck columns leave fewer than d_r dead columns, so the
  // pass runs only with d_r stuck columns and every other block keeps its
  // short finish.
  logic pass_last;
  logic count_valid_q;
  logic count_heavy_q;
  logic count_last_q;
  pos_t count_row_q;
  group_counts_t dead_group;
  group_counts_t dead_group_q;
  logic sum_valid_q;
  logic sum_heavy_q;
  logic sum_last_q;
  pos_t sum_row_q;
  logic [MAX_N-1:0] sum_mask_q;
  logic [COUNT_W-1:0] dead_total;
  logic row_dead;
  logic add_valid_q;
  logic add_last_q;
  logic add_dead_q;
  logic [MAX_N-1:0] add_mask_q;
  logic column_end_q;

  assign pass_start = sum_q && pass_needed;
  assign pass_last  = pass_row_q == last_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_read_q   <= 1'b0;
      count_valid_q <= 1'b0;
      sum_valid_q   <= 1'b0;
      add_valid_q   <= 1'b0;
      add_last_q    <= 1'b0;
      column_end_q  <= 1'b0;
      column_sum_q  <= 1'b0;
    end else begin
      if (pass_start) begin
        pass_read_q <= 1'b1;
      end else if (pass_read_q && pass_last) begin
        pass_read_q <= 1'b0;
      end
      count_valid_q <= pass_read_q;
      sum_valid_q   <= count_valid_q;
      add_valid_q   <= sum_valid_q;
      add_last_q    <= sum_valid_q && sum_last_q;
      column_end_q  <= add_valid_q && add_last_q;
      column_sum_q  <= column_end_q;
    end
  end

  vx_formatter_line_count #(
      .LINES      (MAX_N),
      .TOTAL_W    (COUNT_W),
      .GROUP_LANES(LANES_IN)
  ) u_dead_count (
      .lanes     (mask_rdata & stuck_q),
      .groups    (dead_group),
      .sum_groups(dead_group_q),
      .total     (dead_total)
  );

  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_row_q <= '0;
    end else if (pass_read_q) begin
      pass_row_q <= pass_row_q + 1'b1;
    end

    if (pass_read_q) begin
      count_row_q   <= pass_row_q;
      count_heavy_q <= heavy_out_q[pass_row_q];
      count_last_q  <= pass_last;
    end

    if (count_valid_q) begin
      dead_group_q <= dead_group;
      sum_mask_q <= mask_rdata;
      sum_row_q <= count_row_q;
      sum_heavy_q <= count_heavy_q;
      sum_last_q <= count_last_q;
    end

    if (block_final) begin
      dead_q <= row_only ? heavy_rows_q & row_list : '0;
    end else if (sum_valid_q) begin
      dead_q[sum_row_q] <= row_dead;
    end

    if (sum_valid_q) begin
      add_dead_q <= row_dead;
      add_mask_q <= sum_mask_q;
    end
  end

  assign row_dead = sum_heavy_q && dead_total >= row_distance_q;

  // e(c) takes the mask of every dead row one stage after the decision and
  // saturates above every distance
  logic [MAX_N-1:0][HEAVY_W-1:0] dead_count_q;

  for (genvar c = 0; c < MAX_N; c++) begin : g_dead_count
    always_ff @(posedge clk) begin
      if (pass_start) begin
        dead_count_q[c] <= '0;
      end else if (add_valid_q && add_dead_q && add_mask_q[c] && dead_count_q[c] != '1) begin
        dead_count_q[c] <= dead_count_q[c] + 1'b1;
      end
    end
  end

  // dead columns and overload
  logic [MAX_N-1:0] column_dead;
  logic [MAX_N-1:0] dead_cols_q;
  group_counts_t column_group;
  group_counts_t column_group_q;
  logic [COUNT_W-1:0] column_total;
  logic overload_q;

  always_comb begin
    for (int c = 0; c < MAX_N; c++) begin
      column_dead[c] = column_mask[c] && dead_count_q[c] >= col_distance_q;
    end
  end

  vx_formatter_line_count #(
      .LINES      (MAX_N),
      .TOTAL_W    (COUNT_W),
      .GROUP_LANES(LANES_IN)
  ) u_column_count (
      .lanes     (column_dead),
      .groups    (column_group),
      .sum_groups(column_group_q),
      .total     (column_total)
  );

  always_ff @(posedge clk) begin
    if (block_final) begin
      dead_cols_q <= '0;
    end else if (column_end_q) begin
      dead_cols_q <= column_dead;
    end

    if (column_end_q) begin
      column_group_q <= column_group;
    end

    if (block_final) begin
      overload_q <= 1'b0;
    end else if (column_sum_q) begin
      overload_q <= column_total >= row_distance_q;
    end
  end

  assign line_end_heavy = line_heavy;
  assign line_end_erased = line_bitmap_q[MAX_3D_N-1:0];
  assign checks_done = done_q;
  assign erasure_count = erasure_count_q;
  assign erasure_overload = overload_q;
  assign dead_rows = dead_q;
  assign dead_cols = dead_cols_q;

`ifndef SYNTHESIS
  a_distances_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_end || block_final |-> row_distance_q == COUNT_W'(code_d(
      row_code
  )) && col_distance_q == HEAVY_W'(code_d(
      col_code
  )));

  a_no_beat_while_finishing :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q || sum_q || done_q || pass_read_q || count_valid_q || sum_valid_q || add_valid_q
      || column_end_q || column_sum_q |-> !beat_valid);

  a_done_without_pass :
  assert property (@(posedge clk) disable iff (!rst_n) sum_q && !pass_needed |=> checks_done && !erasure_overload);

  a_pass_starts_at_row_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start |=> pass_read_q && pass_row_q == '0);

  a_pass_takes_every_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_read_q && !pass_last |=> pass_read_q && pass_row_q == $past(
      pass_row_q
  ) + 1'b1);

  a_pass_ends_in_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_read_q && pass_last |=> !pass_read_q ##5 checks_done);

  a_pass_only_with_stuck_cols :
  assert property (@(posedge clk) disable iff (!rst_n) pass_read_q |-> pass_needed);

  a_mask_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(mask_write && pass_read_q));

  a_dead_rows_heavy :
  assert property (@(posedge clk) disable iff (!rst_n) checks_done |-> (dead_q & ~heavy_out_q) == '0);

  a_dead_cols_stuck :
  assert property (@(posedge clk) disable iff (!rst_n) checks_done |-> (dead_cols_q & ~stuck_q) == '0);

  a_columns_after_last_add :
  assert property (@(posedge clk) disable iff (!rst_n) column_end_q || column_sum_q |-> !add_valid_q);

  a_overload_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      checks_done && erasure_overload |-> $countones(
      dead_q
  ) >= 32'(col_distance_q) && $countones(
      dead_cols_q
  ) >= 32'(row_distance_q));

  a_row_only_without_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_read_q || column_sum_q |-> !row_only);

  a_row_only_dead_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      checks_done && row_only |-> dead_q == (heavy_out_q & row_list) && dead_cols_q == '0
      && !erasure_overload);

  a_overload_from_dead_cols :
  assert property (@(posedge clk) disable iff (!rst_n)
      checks_done |-> erasure_overload == ($countones(
      dead_cols_q
  ) >= 32'(row_distance_q)));

  a_row_only_columns_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_only |-> !bitmap_write && !heavy_write && !stuck_write && !group_write && !mask_enable
      && !pass_start && !add_valid_q ##1 $stable(
      line_bitmap_q
  ) && $stable(
      heavy_count_q
  ) && $stable(
      stuck_q
  ) && $stable(
      group_count_q
  ) && $stable(
      dead_count_q
  ))
  else $error("vx_formatter_erasures: column erasure store used in a row-only block");
`endif

endmodule
