module vx_formatter_position (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  vx_pkg::code_e                                desc_row_code,
    input  vx_pkg::short_t                               desc_row_short,
    input  vx_pkg::code_e                                desc_col_code,
    input  vx_pkg::short_t                               desc_col_short,
    input  logic                                         desc_depth_en,
    input  vx_pkg::code_e                                desc_depth_code,
    input  vx_pkg::short_t                               desc_depth_short,
    input  vx_pkg::pos_t                                 desc_stride,
    input  logic              [vx_pkg::PLANE_STEP_W-1:0] desc_stride_planes,
    input  vx_pkg::pos_t                                 desc_offset,
    input  logic              [vx_pkg::PLANE_STEP_W-1:0] desc_offset_planes,
    input  logic                                         desc_row_only,
    input  logic              [       vx_pkg::MAX_N-1:0] row_map,
    input  logic                                         block_waiting,
    input  logic                                         block_idle,
    input  logic                                         start_beat,
    input  logic                                         advance,
    output logic              [                     3:0] beat,
    output logic                                         first_line,
    output vx_pkg::pos_t                                 row,
    output vx_pkg::plane_t                               plane,
    output vx_pkg::flat_row_t                            flat_row,
    output logic                                         line_last,
    output logic                                         block_last,
    output logic                                         half_beat
);

  import vx_pkg::*;

  localparam int unsigned BEAT_W = 4;
  localparam int unsigned PLANE_SUM_W = PLANE_W + 1;
  localparam int unsigned WORDS_W = 4;

  // block geometry
  // The registers follow the head descriptor while the unit waits, so that
  // they hold the popped one after the start edge and add no load to the
  // start decision. Every line has at least two beats, so the start beat
  // never ends a line and reads none of them.
  pos_t stride_q;
  logic [PLANE_STEP_W-1:0] stride_planes_q;
  line_count_t stride_flat_q;
  logic [COUNT_W-1:0] row_count_q;
  logic [PLANE_SUM_W-1:0] plane_count_q;
  line_count_t flat_count_q;
  flat_row_t last_line_q;
  logic [BEAT_W-1:0] last_beat_q;
  logic odd_words_q;
  logic row_only_q;

  logic [COUNT_W-1:0] desc_rows;
  logic [PLANE_SUM_W-1:0] desc_planes;
  logic [WORDS_W-1:0] desc_row_words;
  logic [WORDS_W-1:0] desc_plane_words;
  line_count_t desc_flat_rows;
  line_count_t desc_stride_flat;
  flat_row_t desc_offset_flat;

  // A 3D stride and offset lie below 256 and every dimension of a 3D block
  // has at most eight words, so the flat stride, offset and line count are
  // formed from small products of word counts. The descriptor arrives late
  // in the cycle, and a full product would not fit on the start path.
  always_comb begin
    desc_rows = COUNT_W'(line_n(desc_col_code, desc_col_short));
    desc_planes = desc_depth_en ? PLANE_SUM_W'(line_n(desc_depth_code, desc_depth_short)) :
        PLANE_SUM_W'(1);
    desc_row_words = WORDS_W'(line_words(desc_col_code, desc_col_short));
    desc_plane_words = WORDS_W'(line_words(desc_depth_code, desc_depth_short));

    desc_flat_rows = LINE_COUNT_W'(desc_rows);
    desc_stride_flat = LINE_COUNT_W'(desc_stride);
    desc_offset_flat = FLAT_ROW_W'(desc_offset);
    if (desc_depth_en) begin
      desc_flat_rows = (LINE_COUNT_W'(desc_plane_words) * LINE_COUNT_W'(desc_row_words)) << 6;
      desc_stride_flat = LINE_COUNT_W'({
        desc_stride[POS_W-1:3] + PLANE_W'(desc_stride_planes) * PLANE_W'(desc_row_words),
        desc_stride[2:0]
      });
      desc_offset_flat = FLAT_ROW_W'({
        desc_offset[POS_W-1:3] + PLANE_W'(desc_offset_planes) * PLANE_W'(desc_row_words),
        desc_offset[2:0]
      });
    end
  end

  always_ff @(posedge clk) begin
    if (block_waiting) begin
      stride_q <= desc_stride;
      stride_planes_q <= desc_depth_en ? desc_stride_planes : '0;
      stride_flat_q <= desc_stride_flat;
      row_count_q <= desc_rows;
      plane_count_q <= desc_planes;
      flat_count_q <= desc_flat_rows;
      last_line_q <= FLAT_ROW_W'(desc_flat_rows - 1'b1);
      last_beat_q <= BEAT_W'((line_words(desc_row_code, desc_row_short) - 1) >> 1);
      odd_words_q <= desc_row_short[0];
      row_only_q <= desc_row_only;
    end
  end

  // listed rows of a row-only block
  pos_t row_q;
  pos_t pick_first;
  pos_t pick_row;
  logic pick_found;

  vx_formatter_row_pick u_row_pick (
      .clk(clk),
      .rst_n(rst_n),
      .row_map(row_map),
      .block_idle(block_idle),
      .line_row(row_q),
      .first_row(pick_first),
      .next_row(pick_row),
      .next_found(pick_found)
  );

  // start of the block
  pos_t start_row;
  plane_t start_plane;
  flat_row_t start_flat;

  always_comb begin
    start_row   = desc_row_only ? pick_first : desc_offset;
    start_plane = desc_depth_en ? plane_t'(desc_offset_planes) : '0;
    start_flat  = desc_row_only ? FLAT_ROW_W'(pick_first) : desc_offset_flat;
  end

  // position of the beat
  logic [BEAT_W-1:0] beat_q;
  flat_row_t line_q;
  plane_t plane_q;
  flat_row_t flat_q;
  logic [BEAT_W-1:0] current_beat;
  flat_row_t current_line;
  pos_t current_row;
  plane_t current_plane;
  flat_row_t current_flat;

  always_comb begin
    current_beat = start_beat ? '0 : beat_q;
    current_line = start_beat ? '0 : line_q;
    current_row = start_beat ? start_row : row_q;
    current_plane = start_beat ? start_plane : plane_q;
    current_flat = start_beat ? start_flat : flat_q;
    line_last = !start_beat && beat_q == last_beat_q;
    block_last = line_last && (row_only_q ? !pick_found : line_q == last_line_q);
    half_beat = line_last && odd_words_q;
  end

  // next line
  // The row steps by the stride and carries once into the plane, which wraps
  // once at n_d'. The flat row steps by the whole stride and wraps at
  // n_d' n_c' on its own, so that no product is formed per line.
  logic [COUNT_W-1:0] row_sum;
  logic row_carry;
  pos_t next_row;
  logic [PLANE_SUM_W-1:0] plane_sum;
  plane_t next_plane;
  line_count_t flat_sum;
  flat_row_t next_flat;

  always_comb begin
    row_sum = COUNT_W'(row_q) + COUNT_W'(stride_q);
    row_carry = row_sum >= row_count_q;
    next_row = row_carry ? pos_t'(row_sum - row_count_q) : pos_t'(row_sum);

    plane_sum = PLANE_SUM_W'(plane_q) + PLANE_SUM_W'(stride_planes_q) + PLANE_SUM_W'(row_carry);
    next_plane = plane_sum >= plane_count_q ? plane_t'(plane_sum - plane_count_q) :
        plane_t'(plane_sum);

    flat_sum = LINE_COUNT_W'(flat_q) + stride_flat_q;
    next_flat = flat_sum >= flat_count_q ? FLAT_ROW_W'(flat_sum - flat_count_q) :
        FLAT_ROW_W'(flat_sum);

    if (row_only_q) begin
      next_row   = pick_row;
      next_plane = '0;
      next_flat  = FLAT_ROW_W'(pick_row);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (line_last) begin
        beat_q  <= '0;
        line_q  <= current_line + 1'b1;
        row_q   <= next_row;
        plane_q <= next_plane;
        flat_q  <= next_flat;
      end else begin
        beat_q  <= current_beat + 1'b1;
        line_q  <= current_line;
        row_q   <= current_row;
        plane_q <= current_plane;
        flat_q  <= current_flat;
      end
    end
  end

  assign beat = current_beat;
  assign first_line = current_line == '0;
  assign row = current_row;
  assign plane = current_plane;
  assign flat_row = current_flat;

`ifndef SYNTHESIS
  logic geometry_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry_valid_q <= 1'b0;
    end else if (block_waiting) begin
      geometry_valid_q <= 1'b1;
    end
  end

  a_geometry_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) advance && !start_beat |-> geometry_valid_q);

  a_flat_row_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && !start_beat |-> 32'(flat_q) == 32'(plane_q) * 32'(row_count_q) + 32'(row_q));

  a_flat_row_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && !start_beat |-> LINE_COUNT_W'(flat_q) < flat_count_q
      && COUNT_W'(row_q) < row_count_q && PLANE_SUM_W'(plane_q) < plane_count_q);

  a_start_flat_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_beat && !desc_row_only |-> 32'(start_flat) == 32'(start_plane) * line_n(
      desc_col_code, desc_col_short
  ) + 32'(start_row));

  a_stride_below_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && !start_beat |-> stride_flat_q < flat_count_q
      && 32'(stride_flat_q) == 32'(stride_planes_q) * 32'(row_count_q) + 32'(stride_q));

  a_line_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && !start_beat |-> line_q <= last_line_q);
`endif

endmodule
