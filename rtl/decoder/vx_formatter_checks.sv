module vx_formatter_checks (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  vx_pkg::code_e                              row_code,
    input  vx_pkg::code_e                              col_code,
    input  vx_pkg::short_t                             row_short,
    input  vx_pkg::short_t                             col_short,
    input  logic                                       beat_valid,
    input  logic           [                      3:0] beat_index,
    input  vx_pkg::pos_t                               beat_row,
    input  logic                                       beat_first_line,
    input  logic                                       beat_line_first,
    input  logic                                       beat_line_last,
    input  logic                                       beat_block_first,
    input  logic                                       beat_block_last,
    input  logic           [                     15:0] beat_hard,
    input  logic           [                     15:0] beat_erased,
    output logic                                       checks_done,
    output logic           [vx_pkg::BLOCK_COUNT_W-1:0] erasure_count,
    output logic                                       erasure_overload,
    output logic           [        vx_pkg::MAX_N-1:0] row_valid,
    output logic           [        vx_pkg::MAX_N-1:0] col_valid,
    output logic           [        vx_pkg::MAX_N-1:0] dead_rows,
    output logic           [        vx_pkg::MAX_N-1:0] dead_cols
);

  import vx_pkg::*;

  localparam int unsigned LANES_IN = 16;
  localparam int unsigned GF_W = 8;
  localparam int unsigned LANE_COUNT_W = 5;
  localparam int unsigned HEAVY_W = 3;
  localparam int unsigned GROUP_COUNT_W = 5;
  localparam int unsigned NUM_GROUPS = MAX_N / LANES_IN;

  typedef logic [GF_W-1:0] element_t;
  typedef element_t [LANES_IN-1:0] lane_table_t;
  typedef logic [2*GF_W-1:0] element_pair_t;
  typedef element_pair_t [MAX_N-1:0] column_table_t;

  // row syndrome constants
  // lane k of a beat adds alpha^(14-k) (cubed for s3), and the running sum is
  // multiplied by alpha^16 (alpha^48) per beat, so lane 15 of an inner beat
  // takes alpha^-1. The last beat of a line with an odd word count holds
  // eight lanes, which take alpha^(6-k) after a step of alpha^8 (alpha^24).
  function automatic lane_table_t build_lane_table(int unsigned m, int unsigned power,
                                                   int unsigned lanes);
    lane_table_t table_out;
    int unsigned order;
    order = (1 << m) - 1;
    table_out = '0;
    for (int unsigned k = 0; k < lanes; k++) begin
      table_out[k] = gf_alpha_pow(power * (lanes - 2 + order - k), m);
    end
    return table_out;
  endfunction

  // X(r) and X(r)^3 of every row in the parent column code, zero for row
  // n-1. Row r of a column shortened by s is entry r + s.
  function automatic column_table_t build_column_table(code_e code);
    column_table_t table_out;
    element_t value;
    int unsigned m;
    m = code_m(code);
    table_out = '0;
    value = 8'd1;
    for (int r = int'(code_n(code)) - 2; r >= 0; r--) begin
      table_out[r] = {gf_mul(gf_mul(value, value, m), value, m), value};
      value = gf_mul_x(value, m);
    end
    return table_out;
  endfunction

  function automatic logic [MAX_N-1:0] line_mask(code_e code, short_t shortening);
    logic [MAX_N-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < MAX_N; i++) begin
      mask[i] = i < line_n(code, shortening);
    end
    return mask;
  endfunction

  localparam lane_table_t LaneS1M6 = build_lane_table(6, 1, LANES_IN);
  localparam lane_table_t LaneS1M7 = build_lane_table(7, 1, LANES_IN);
  localparam lane_table_t LaneS1M8 = build_lane_table(8, 1, LANES_IN);
  localparam lane_table_t LaneS3M8 = build_lane_table(8, 3, LANES_IN);
  localparam lane_table_t HalfS1M6 = build_lane_table(6, 1, LANES_IN / 2);
  localparam lane_table_t HalfS1M7 = build_lane_table(7, 1, LANES_IN / 2);
  localparam lane_table_t HalfS1M8 = build_lane_table(8, 1, LANES_IN / 2);
  localparam lane_table_t HalfS3M8 = build_lane_table(8, 3, LANES_IN / 2);
  localparam element_t StepS1M6 = gf_alpha_pow(16, 6);
  localparam element_t StepS1M7 = gf_alpha_pow(16, 7);
  localparam element_t StepS1M8 = gf_alpha_pow(16, 8);
  localparam element_t StepS3M8 = gf_alpha_pow(48, 8);
  localparam element_t HalfStepS1M6 = gf_alpha_pow(8, 6);
  localparam element_t HalfStepS1M7 = gf_alpha_pow(8, 7);
  localparam element_t HalfStepS1M8 = gf_alpha_pow(8, 8);
  localparam element_t HalfStepS3M8 = gf_alpha_pow(24, 8);
  localparam column_table_t ColumnN64 = build_column_table(CODE_N64);
  localparam column_table_t ColumnN128 = build_column_table(CODE_N128);
  localparam column_table_t ColumnN256 = build_column_table(CODE_N256);

  // row syndromes
  // The formatter clears the ignored lanes of a half beat, so they add
  // nothing to the syndromes, the parities or the erasure counts.
  lane_table_t lane_s1;
  lane_table_t lane_s3;
  element_t beat_s1;
  element_t beat_s3;
  element_t carried_s1;
  element_t carried_s3;
  element_t row_s1_q;
  element_t row_s3_q;
  logic row_parity_q;
  logic half_beat;
  int unsigned extension_lane;

  always_comb begin
    half_beat = beat_line_last && row_short[0];
    extension_lane = half_beat ? LANES_IN / 2 - 1 : LANES_IN - 1;

    case (row_code)
      CODE_N64: begin
        lane_s1 = half_beat ? HalfS1M6 : LaneS1M6;
        carried_s1 = half_beat ? gf_mul(row_s1_q, HalfStepS1M6, 6) : gf_mul(row_s1_q, StepS1M6, 6);
      end
      CODE_N128: begin
        lane_s1 = half_beat ? HalfS1M7 : LaneS1M7;
        carried_s1 = half_beat ? gf_mul(row_s1_q, HalfStepS1M7, 7) : gf_mul(row_s1_q, StepS1M7, 7);
      end
      default: begin
        lane_s1 = half_beat ? HalfS1M8 : LaneS1M8;
        carried_s1 = half_beat ? gf_mul(row_s1_q, HalfStepS1M8, 8) : gf_mul(row_s1_q, StepS1M8, 8);
      end
    endcase
    lane_s3 = half_beat ? HalfS3M8 : LaneS3M8;
    carried_s3 = half_beat ? gf_mul(row_s3_q, HalfStepS3M8, 8) : gf_mul(row_s3_q, StepS3M8, 8);

    beat_s1 = '0;
    beat_s3 = '0;
    for (int k = 0; k < LANES_IN; k++) begin
      if (beat_hard[k] && !(beat_line_last && k == extension_lane)) begin
        beat_s1 = beat_s1 ^ lane_s1[k];
        beat_s3 = beat_s3 ^ lane_s3[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      row_s1_q <= beat_s1 ^ (beat_line_first ? '0 : carried_s1);
      row_s3_q <= beat_s3 ^ (beat_line_first ? '0 : carried_s3);
      row_parity_q <= (^beat_hard) ^ (beat_line_first ? 1'b0 : row_parity_q);
    end
  end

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

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      line_erasures_q <= COUNT_W'(beat_erasures) + (beat_line_first ? '0 : line_erasures_q);
      beat_erasures_q <= beat_erasures;
      line_bitmap_q[beat_index*LANES_IN+:LANES_IN] <= beat_erased;
    end
  end

  // column syndromes
  pos_t column_index;
  element_pair_t column_entry;

  assign column_index = beat_row + (pos_t'(col_short) << 3);

  always_comb begin
    case (col_code)
      CODE_N64:  column_entry = ColumnN64[column_index];
      CODE_N128: column_entry = ColumnN128[column_index];
      default:   column_entry = ColumnN256[column_index];
    endcase
  end

  element_t [MAX_N-1:0] col_s1_q;
  element_t [MAX_N-1:0] col_s3_q;
  logic [MAX_N-1:0] col_parity_q;

  for (genvar c = 0; c < MAX_N; c++) begin : g_column
    always_ff @(posedge clk) begin
      if (beat_valid && beat_index == 4'(c / LANES_IN)) begin
        col_s1_q[c] <= (beat_hard[c%LANES_IN] ? column_entry[GF_W-1:0] : '0)
            ^ (beat_first_line ? '0 : col_s1_q[c]);
        col_s3_q[c] <= (beat_hard[c%LANES_IN] ? column_entry[2*GF_W-1:GF_W] : '0)
            ^ (beat_first_line ? '0 : col_s3_q[c]);
        col_parity_q[c] <= beat_hard[c%LANES_IN] ^ (beat_first_line ? 1'b0 : col_parity_q[c]);
      end
    end
  end

  // line end
  logic line_end_q;
  logic line_end_first_q;
  logic block_step_valid_q;
  logic block_step_first_q;
  logic block_step_last_q;
  pos_t line_end_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_end_q <= 1'b0;
      block_step_valid_q <= 1'b0;
    end else begin
      line_end_q <= beat_valid && beat_line_last;
      block_step_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      line_end_first_q <= beat_first_line;
      line_end_row_q <= beat_row;
      block_step_first_q <= beat_block_first;
      block_step_last_q <= beat_block_last;
    end
  end

  // The settings of the codes are registered, so that the wide logic behind
  // them does not start at the descriptor. They are first read at the end of
  // the first line, at least four cycles after the codes change.
  logic row_code_t2_q;
  logic col_code_t2_q;
  logic [COUNT_W-1:0] row_distance_q;
  logic [HEAVY_W-1:0] col_distance_q;
  logic [MAX_N-1:0] row_mask_q;
  logic [MAX_N-1:0] column_mask_q;
  pos_t last_row_q;
  logic line_heavy;
  logic line_codeword;

  always_ff @(posedge clk) begin
    row_code_t2_q <= row_code == CODE_N256;
    col_code_t2_q <= col_code == CODE_N256;
    row_distance_q <= COUNT_W'(code_d(row_code));
    col_distance_q <= HEAVY_W'(code_d(col_code));
    row_mask_q <= line_mask(col_code, col_short);
    column_mask_q <= line_mask(row_code, row_short);
    last_row_q <= pos_t'(line_n(col_code, col_short) - 1);
  end

  assign line_heavy = line_erasures_q >= row_distance_q;
  assign line_codeword = row_s1_q == '0 && (!row_code_t2_q || row_s3_q == '0) && !row_parity_q;

  logic [MAX_N-1:0] row_valid_q;
  logic [MAX_N-1:0] heavy_rows_q;
  logic [MAX_N-1:0][HEAVY_W-1:0] heavy_count_q;
  logic [BLOCK_COUNT_W-1:0] block_erasures_q;

  always_ff @(posedge clk) begin
    if (line_end_q) begin
      row_valid_q[line_end_row_q]  <= line_codeword;
      heavy_rows_q[line_end_row_q] <= line_heavy;
    end
    if (block_step_valid_q) begin
      block_erasures_q <= BLOCK_COUNT_W'(beat_erasures_q)
          + (block_step_first_q ? '0 : block_erasures_q);
    end
  end

  // h(c) counts erasures of heavy rows only and saturates above every distance
  for (genvar c = 0; c < MAX_N; c++) begin : g_heavy
    logic [HEAVY_W-1:0] base;
    logic add;

    assign base = line_end_first_q ? '0 : heavy_count_q[c];
    assign add  = line_heavy && line_bitmap_q[c] && column_mask_q[c];

    always_ff @(posedge clk) begin
      if (line_end_q) begin
        heavy_count_q[c] <= (add && base != '1) ? base + 1'b1 : base;
      end
    end
  end

  // block results
  logic final_q;
  logic count_q;
  logic sum_q;
  logic done_q;
  logic pass_start;
  logic column_sum_q;
  logic pass_read_q;
  pos_t pass_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q <= 1'b0;
      count_q <= 1'b0;
      sum_q   <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      final_q <= block_step_valid_q && block_step_last_q;
      count_q <= final_q;
      sum_q   <= count_q;
      done_q  <= (sum_q && !pass_start) || column_sum_q;
    end
  end

  logic [MAX_N-1:0] stuck_q;
  logic [MAX_N-1:0] col_valid_q;
  logic [MAX_N-1:0] row_valid_out_q;
  logic [MAX_N-1:0] heavy_out_q;
  logic [MAX_N-1:0] dead_q;
  logic [BLOCK_COUNT_W-1:0] erasure_count_q;

  always_ff @(posedge clk) begin
    if (final_q) begin
      for (int c = 0; c < MAX_N; c++) begin
        stuck_q[c] <= column_mask_q[c] && heavy_count_q[c] >= col_distance_q;
        col_valid_q[c] <= column_mask_q[c] && col_s1_q[c] == '0
            && (!col_code_t2_q || col_s3_q[c] == '0) && !col_parity_q[c];
      end
      row_valid_out_q <= row_valid_q & row_mask_q;
      heavy_out_q <= heavy_rows_q & row_mask_q;
      erasure_count_q <= block_erasures_q;
    end
  end

  // line counts in two steps, groups of one input beat and then their sum
  typedef logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group_counts_t;

  function automatic group_counts_t count_groups(logic [MAX_N-1:0] lines);
    group_counts_t counts;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      counts[g] = '0;
      for (int k = 0; k < LANES_IN; k++) begin
        counts[g] = counts[g] + GROUP_COUNT_W'(lines[g*LANES_IN+k]);
      end
    end
    return counts;
  endfunction

  function automatic logic [COUNT_W-1:0] sum_groups(group_counts_t counts);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      total = total + COUNT_W'(counts[g]);
    end
    return total;
  endfunction

  // stuck column count
  group_counts_t group_count;
  group_counts_t group_count_q;
  logic [COUNT_W-1:0] stuck_total;
  logic pass_needed;

  assign group_count = count_groups(stuck_q);
  assign stuck_total = sum_groups(group_count_q);

  assign pass_needed = stuck_total >= row_distance_q;

  always_ff @(posedge clk) begin
    if (count_q) begin
      group_count_q <= group_count;
    end
  end

  // erasure masks of heavy lines, read back by the dead row pass
  logic mask_enable;
  logic mask_write;
  pos_t mask_addr;
  logic [MAX_N-1:0] mask_rdata;

  assign mask_write  = line_end_q && line_heavy;
  assign mask_enable = mask_write || (pass_read_q && heavy_out_q[pass_row_q]);
  assign mask_addr   = mask_write ? line_end_row_q : pass_row_q;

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
  assign pass_last  = pass_row_q == last_row_q;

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

  assign dead_group = count_groups(mask_rdata & stuck_q);
  assign dead_total = sum_groups(dead_group_q);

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

    if (final_q) begin
      dead_q <= '0;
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
      column_dead[c] = column_mask_q[c] && dead_count_q[c] >= col_distance_q;
    end
  end

  assign column_group = count_groups(column_dead);
  assign column_total = sum_groups(column_group_q);

  always_ff @(posedge clk) begin
    if (final_q) begin
      dead_cols_q <= '0;
    end else if (column_end_q) begin
      dead_cols_q <= column_dead;
    end

    if (column_end_q) begin
      column_group_q <= column_group;
    end

    if (final_q) begin
      overload_q <= 1'b0;
    end else if (column_sum_q) begin
      overload_q <= column_total >= row_distance_q;
    end
  end

  assign checks_done = done_q;
  assign erasure_count = erasure_count_q;
  assign erasure_overload = overload_q;
  assign row_valid = row_valid_out_q;
  assign col_valid = col_valid_q;
  assign dead_rows = dead_q;
  assign dead_cols = dead_cols_q;

`ifndef SYNTHESIS
  a_block_starts_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_block_first |-> beat_line_first && beat_first_line);

  a_last_beat_ends_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_block_last |-> beat_line_last);

  // the column table is read at row + s, which stays inside the parent code
  a_row_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> 32'(beat_row) < line_n(
      col_code, col_short
  ) && 32'(column_index) < code_n(
      col_code
  ));

  logic [3:0] last_beat_index;

  assign last_beat_index = 4'((line_words(row_code, row_short) - 1) >> 1);

  a_beat_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_index <= last_beat_index
      && beat_line_last == (beat_index == last_beat_index));

  a_code_settings_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_end_q || final_q |-> row_distance_q == COUNT_W'(code_d(
      row_code
  )) && col_distance_q == HEAVY_W'(code_d(
      col_code
  )) && row_mask_q == line_mask(
      col_code, col_short
  ) && column_mask_q == line_mask(
      row_code, row_short
  ) && 32'(last_row_q) + 1 == line_n(
      col_code, col_short
  ) && row_code_t2_q == (row_code == CODE_N256) && col_code_t2_q == (col_code == CODE_N256));

  a_no_beat_while_finishing :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_q || count_q || sum_q || done_q || pass_read_q || count_valid_q || sum_valid_q
      || add_valid_q || column_end_q || column_sum_q |-> !beat_valid);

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

  a_overload_from_dead_cols :
  assert property (@(posedge clk) disable iff (!rst_n)
      checks_done |-> erasure_overload == ($countones(
      dead_cols_q
  ) >= 32'(row_distance_q)));
`endif

endmodule
