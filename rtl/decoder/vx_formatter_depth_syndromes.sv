module vx_formatter_depth_syndromes (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  vx_pkg::code_e                                col_code,
    input  vx_pkg::short_t                               col_short,
    input  vx_pkg::code_e                                depth_code,
    input  vx_pkg::short_t                               depth_short,
    input  logic                [  vx_pkg::MAX_3D_N-1:0] column_mask,
    input  logic                                         beat_valid,
    input  logic                                         beat_block_first,
    input  logic                [                   3:0] beat_index,
    input  vx_pkg::pos_t                                 beat_row,
    input  vx_pkg::plane_t                               beat_plane,
    input  logic                [                  15:0] beat_hard,
    output vx_pkg::line_count_t                          fail_cols,
    output vx_pkg::line_count_t                          fail_depth,
    output logic                [  vx_pkg::MAX_3D_N-1:0] fail_col_map,
    output logic                [vx_pkg::MAX_PLANES-1:0] fail_col_planes
);

  import vx_pkg::*;

  localparam int unsigned LANES_IN = 16;
  localparam int unsigned GF_W = 7;
  localparam int unsigned TABLE_N = 128;
  localparam int unsigned INDEX_W = $clog2(TABLE_N);
  localparam int unsigned LINE_W = $clog2(MAX_3D_N);
  localparam int unsigned BEAT_W = $clog2(MAX_3D_N / LANES_IN);
  localparam int unsigned TALLY_W = $clog2(MAX_3D_N) + 1;
  localparam int unsigned ADDR_W = LINE_W + BEAT_W;
  localparam int unsigned WORDS = 1 << ADDR_W;
  localparam int unsigned LANE_W = GF_W + 1;
  localparam int unsigned WORD_W = TALLY_W + LANES_IN * LANE_W;

  typedef logic [GF_W-1:0] element_t;
  typedef element_t [TABLE_N-1:0] position_table_t;

  // one lane holds the parity above S1, and the word holds its line tally
  // above the lanes
  typedef struct packed {
    logic [TALLY_W-1:0] tally;
    logic [LANES_IN-1:0][LANE_W-1:0] lanes;
  } word_t;

  // X(j) of every position of a parent code of a 3D block, zero for n-1.
  // Position j of a line shortened by s is entry j + 8 s.
  function automatic position_table_t build_table(code_e code);
    position_table_t table_out;
    logic [7:0] value;
    int unsigned m;
    m = code_m(code);
    table_out = '0;
    value = 8'd1;
    for (int j = int'(code_n(code)) - 2; j >= 0; j--) begin
      table_out[j] = element_t'(value);
      value = gf_mul_x(value, m);
    end
    return table_out;
  endfunction

  localparam position_table_t TableN64 = build_table(CODE_N64);
  localparam position_table_t TableN128 = build_table(CODE_N128);

  function automatic element_t position_element(code_e code, short_t shortening,
                                                logic [LINE_W-1:0] position);
    logic [INDEX_W-1:0] index;
    index = INDEX_W'(position) + (INDEX_W'(shortening) << 3);
    return code == CODE_N64 ? TableN64[index] : TableN128[index];
  endfunction

  function automatic word_t add_beat(word_t old_word, element_t element, logic [LANES_IN-1:0] hard);
    word_t new_word;
    new_word.tally = old_word.tally + 1'b1;
    for (int k = 0; k < LANES_IN; k++) begin
      new_word.lanes[k] = old_word.lanes[k] ^ ({LANE_W{hard[k]}} & {1'b1, element});
    end
    return new_word;
  endfunction

  function automatic logic [TALLY_W-1:0] lane_count(logic [LANES_IN-1:0] lanes);
    logic [TALLY_W-1:0] count;
    count = '0;
    for (int k = 0; k < LANES_IN; k++) begin
      count = count + TALLY_W'(lanes[k]);
    end
    return count;
  endfunction

  function automatic logic [LANES_IN-1:0] failing_lanes(logic [LANES_IN-1:0][LANE_W-1:0] lanes);
    logic [LANES_IN-1:0] failing;
    for (int k = 0; k < LANES_IN; k++) begin
      failing[k] = lanes[k] != '0;
    end
    return failing;
  endfunction

  // line lengths, registered away from the descriptor
  logic [TALLY_W-1:0] rows_q;
  logic [TALLY_W-1:0] planes_q;

  always_ff @(posedge clk) begin
    rows_q   <= TALLY_W'(line_n(col_code, col_short));
    planes_q <= TALLY_W'(line_n(depth_code, depth_short));
  end

  // read stage
  logic [BEAT_W-1:0] beat_word;
  logic [LINE_W-1:0] row_index;
  logic [ADDR_W-1:0] column_addr;
  logic [ADDR_W-1:0] depth_addr;

  assign beat_word   = BEAT_W'(beat_index);
  assign row_index   = LINE_W'(beat_row);
  assign column_addr = {LINE_W'(beat_plane), beat_word};
  assign depth_addr  = {row_index, beat_word};

  logic add_valid_q;
  logic [ADDR_W-1:0] add_column_addr_q;
  logic [ADDR_W-1:0] add_depth_addr_q;
  plane_t add_plane_q;
  logic [BEAT_W-1:0] add_beat_q;
  logic [LANES_IN-1:0] add_hard_q;
  logic [LANES_IN-1:0] add_lanes_q;
  element_t column_element_q;
  element_t depth_element_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      add_column_addr_q <= column_addr;
      add_depth_addr_q <= depth_addr;
      add_plane_q <= beat_plane;
      add_beat_q <= beat_word;
      add_hard_q <= beat_hard;
      add_lanes_q <= column_mask[LANES_IN*beat_word+:LANES_IN];
      column_element_q <= position_element(col_code, col_short, row_index);
      depth_element_q <= position_element(depth_code, depth_short, LINE_W'(beat_plane));
    end
  end

  // syndrome words
  word_t column_old;
  word_t column_new;
  word_t depth_old;
  word_t depth_new;

  vx_formatter_rmw_file #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_column_words (
      .clk(clk),
      .rst_n(rst_n),
      .clear(beat_valid && beat_block_first),
      .read_valid(beat_valid),
      .read_addr(column_addr),
      .read_data(column_old),
      .write_valid(add_valid_q),
      .write_addr(add_column_addr_q),
      .write_data(column_new)
  );

  vx_formatter_rmw_file #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_depth_words (
      .clk(clk),
      .rst_n(rst_n),
      .clear(beat_valid && beat_block_first),
      .read_valid(beat_valid),
      .read_addr(depth_addr),
      .read_data(depth_old),
      .write_valid(add_valid_q),
      .write_addr(add_depth_addr_q),
      .write_data(depth_new)
  );

  assign column_new = add_beat(column_old, column_element_q, add_hard_q);
  assign depth_new  = add_beat(depth_old, depth_element_q, add_hard_q);

  // A word is final with the last line of its plane or of its depth lines,
  // and its failing lanes are taken then.
  logic column_final;
  logic depth_final;
  logic tally_valid_q;
  logic [LANES_IN-1:0] column_failing_q;
  logic [LANES_IN-1:0] depth_failing_q;
  plane_t tally_plane_q;
  logic [BEAT_W-1:0] tally_beat_q;

  assign column_final = column_new.tally == rows_q;
  assign depth_final  = depth_new.tally == planes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tally_valid_q <= 1'b0;
    end else begin
      tally_valid_q <= add_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid_q) begin
      column_failing_q <= failing_lanes(column_new.lanes) & add_lanes_q & {LANES_IN{column_final}};
      depth_failing_q <= failing_lanes(depth_new.lanes) & add_lanes_q & {LANES_IN{depth_final}};
      tally_plane_q <= add_plane_q;
      tally_beat_q <= add_beat_q;
    end
  end

  // counts and maps
  line_count_t fail_cols_q;
  line_count_t fail_depth_q;
  logic [MAX_3D_N-1:0] fail_map_q;
  logic [MAX_PLANES-1:0] fail_planes_q;

  always_ff @(posedge clk) begin
    if (beat_valid && beat_block_first) begin
      fail_cols_q <= '0;
      fail_depth_q <= '0;
      fail_map_q <= '0;
      fail_planes_q <= '0;
    end else if (tally_valid_q) begin
      fail_cols_q <= fail_cols_q + LINE_COUNT_W'(lane_count(column_failing_q));
      fail_depth_q <= fail_depth_q + LINE_COUNT_W'(lane_count(depth_failing_q));
      fail_map_q[LANES_IN*tally_beat_q+:LANES_IN] <= fail_map_q[LANES_IN*tally_beat_q+:LANES_IN]
          | column_failing_q;
      fail_planes_q[tally_plane_q] <= fail_planes_q[tally_plane_q] || column_failing_q != '0;
    end
  end

  assign fail_cols = fail_cols_q;
  assign fail_depth = fail_depth_q;
  assign fail_col_map = fail_map_q;
  assign fail_col_planes = fail_planes_q;

`ifndef SYNTHESIS
  a_beat_in_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> 32'(beat_index) < MAX_3D_N / LANES_IN && 32'(beat_row) < MAX_3D_N);

  a_codes_of_3d_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> col_code != CODE_N256 && col_code != CODE_RESERVED
      && depth_code != CODE_N256 && depth_code != CODE_RESERVED);

  a_tally_within_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      add_valid_q |-> column_new.tally <= rows_q && depth_new.tally <= planes_q);

  a_lengths_current :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid_q |-> 32'(rows_q) == line_n(
      col_code, col_short
  ) && 32'(planes_q) == line_n(
      depth_code, depth_short
  ));
`endif

endmodule
