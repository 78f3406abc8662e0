module vx_formatter_checks (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  vx_pkg::code_e                                   row_code,
    input  vx_pkg::code_e                                   col_code,
    input  vx_pkg::short_t                                  row_short,
    input  vx_pkg::short_t                                  col_short,
    input  logic                                            row_only,
    input  logic                [        vx_pkg::MAX_N-1:0] row_list,
    input  logic                                            depth_en,
    input  vx_pkg::code_e                                   depth_code,
    input  vx_pkg::short_t                                  depth_short,
    input  logic                                            beat_valid,
    input  logic                [                      3:0] beat_index,
    input  vx_pkg::pos_t                                    beat_row,
    input  vx_pkg::plane_t                                  beat_plane,
    input  vx_pkg::flat_row_t                               beat_flat,
    input  logic                                            beat_first_line,
    input  logic                                            beat_line_first,
    input  logic                                            beat_line_last,
    input  logic                                            beat_block_first,
    input  logic                                            beat_block_last,
    input  logic                [                     15:0] beat_hard,
    input  logic                [                     15:0] beat_erased,
    output logic                                            checks_done,
    output logic                [vx_pkg::BLOCK_COUNT_W-1:0] erasure_count,
    output logic                                            erasure_overload,
    output logic                [        vx_pkg::MAX_N-1:0] row_valid,
    output logic                [        vx_pkg::MAX_N-1:0] col_valid,
    output logic                [        vx_pkg::MAX_N-1:0] dead_rows,
    output logic                [        vx_pkg::MAX_N-1:0] dead_cols,
    output logic                [   vx_pkg::MAX_PLANES-1:0] fail_planes,
    output logic                [   vx_pkg::MAX_PLANES-1:0] dead_planes,
    output vx_pkg::line_count_t                             fail_rows,
    output vx_pkg::line_count_t                             fail_cols,
    output vx_pkg::line_count_t                             fail_depth,
    output vx_pkg::line_count_t                             dead_row_count,
    output vx_pkg::line_count_t                             dead_col_count,
    output vx_pkg::line_count_t                             dead_depth_count
);

  import vx_pkg::*;

  function automatic logic [MAX_N-1:0] line_mask(code_e code, short_t shortening);
    logic [MAX_N-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < MAX_N; i++) begin
      mask[i] = i < line_n(code, shortening);
    end
    return mask;
  endfunction

  // line end
  logic line_end_q;
  logic line_end_first_q;
  logic block_step_valid_q;
  logic block_step_first_q;
  logic block_step_last_q;
  pos_t line_end_row_q;
  plane_t line_end_plane_q;
  flat_row_t line_end_flat_q;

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
      line_end_plane_q <= beat_plane;
      line_end_flat_q <= beat_flat;
      block_step_first_q <= beat_block_first;
      block_step_last_q <= beat_block_last;
    end
  end

  // The settings of the codes are registered, so that the wide logic behind
  // them does not start at the descriptor. They are first read at the end of
  // the first line, at least four cycles after the codes change.
  logic row_code_t2_q;
  logic col_code_t2_q;
  logic [MAX_N-1:0] row_mask_q;
  logic [MAX_N-1:0] column_mask_q;
  pos_t last_row_q;

  always_ff @(posedge clk) begin
    row_code_t2_q <= row_code == CODE_N256;
    col_code_t2_q <= col_code == CODE_N256;
    row_mask_q <= line_mask(col_code, col_short);
    column_mask_q <= line_mask(row_code, row_short);
    last_row_q <= pos_t'(line_n(col_code, col_short) - 1);
  end

  // syndromes
  logic line_codeword;
  logic [MAX_N-1:0] column_codeword;

  vx_formatter_syndromes u_syndromes (
      .clk(clk),
      .rst_n(rst_n),
      .row_code(row_code),
      .col_code(col_code),
      .row_odd_words(row_short[0]),
      .col_short(col_short),
      .row_only(row_only),
      .beat_valid(beat_valid),
      .beat_index(beat_index),
      .beat_row(beat_row),
      .beat_first_line(beat_first_line),
      .beat_line_first(beat_line_first),
      .beat_line_last(beat_line_last),
      .beat_hard(beat_hard),
      .row_code_t2(row_code_t2_q),
      .col_code_t2(col_code_t2_q),
      .line_codeword(line_codeword),
      .column_codeword(column_codeword)
  );

  logic [MAX_N-1:0] row_valid_q;

  always_ff @(posedge clk) begin
    if (line_end_q) begin
      row_valid_q[line_end_row_q] <= line_codeword;
    end
  end

  // block results
  logic final_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q <= 1'b0;
    end else begin
      final_q <= block_step_valid_q && block_step_last_q;
    end
  end

  // A row-only block checks its listed rows only, and every other row and
  // every column counts as valid.
  logic [MAX_N-1:0] col_valid_q;
  logic [MAX_N-1:0] row_valid_out_q;

  always_ff @(posedge clk) begin
    if (final_q) begin
      col_valid_q <= row_only ? '1 : column_codeword & column_mask_q;
      row_valid_out_q <= row_only ? row_valid_q | ~row_list : row_valid_q & row_mask_q;
    end
  end

  // erasure counts and overload
  logic line_end_heavy;
  logic [MAX_3D_N-1:0] line_end_erased;
  logic plane_checks_done;
  logic plane_erasure_overload;
  logic [MAX_N-1:0] plane_dead_rows;
  logic [MAX_N-1:0] plane_dead_cols;
  logic [MAX_N-1:0] plane_row_valid;
  logic [MAX_N-1:0] plane_col_valid;

  vx_formatter_erasures u_erasures (
      .clk(clk),
      .rst_n(rst_n),
      .row_code(row_code),
      .col_code(col_code),
      .row_only(row_only),
      .row_list(row_list),
      .depth_en(depth_en),
      .beat_valid(beat_valid),
      .beat_index(beat_index),
      .beat_line_first(beat_line_first),
      .beat_erased(beat_erased),
      .line_end(line_end_q),
      .line_end_first(line_end_first_q),
      .line_end_row(line_end_row_q),
      .block_step_valid(block_step_valid_q),
      .block_step_first(block_step_first_q),
      .block_final(final_q),
      .row_mask(row_mask_q),
      .column_mask(column_mask_q),
      .last_row(last_row_q),
      .line_end_heavy(line_end_heavy),
      .line_end_erased(line_end_erased),
      .checks_done(plane_checks_done),
      .erasure_count(erasure_count),
      .erasure_overload(plane_erasure_overload),
      .dead_rows(plane_dead_rows),
      .dead_cols(plane_dead_cols)
  );

  assign plane_row_valid = row_valid_out_q;
  assign plane_col_valid = col_valid_q;

  // 3D column and depth-line syndromes
  line_count_t depth_fail_cols;
  line_count_t depth_fail_depth;
  logic [MAX_3D_N-1:0] depth_fail_col_map;
  logic [MAX_PLANES-1:0] depth_fail_col_planes;

  vx_formatter_depth_syndromes u_depth_syndromes (
      .clk(clk),
      .rst_n(rst_n),
      .col_code(col_code),
      .col_short(col_short),
      .depth_code(depth_code),
      .depth_short(depth_short),
      .column_mask(column_mask_q[MAX_3D_N-1:0]),
      .beat_valid(beat_valid && depth_en),
      .beat_block_first(beat_block_first),
      .beat_index(beat_index),
      .beat_row(beat_row),
      .beat_plane(beat_plane),
      .beat_hard(beat_hard),
      .fail_cols(depth_fail_cols),
      .fail_depth(depth_fail_depth),
      .fail_col_map(depth_fail_col_map),
      .fail_col_planes(depth_fail_col_planes)
  );

  // 3D rows, projected over the planes
  line_count_t depth_fail_rows_q;
  logic [MAX_3D_N-1:0] depth_fail_row_map_q;
  logic [MAX_PLANES-1:0] depth_fail_row_planes_q;
  logic row_fails;

  assign row_fails = !line_codeword;

  always_ff @(posedge clk) begin
    if (line_end_q && depth_en) begin
      depth_fail_rows_q <= (line_end_first_q ? '0 : depth_fail_rows_q) + LINE_COUNT_W'(row_fails);
      depth_fail_row_map_q <= (line_end_first_q ? '0 : depth_fail_row_map_q)
          | (MAX_3D_N'(row_fails) << line_end_row_q);
      depth_fail_row_planes_q <= (line_end_first_q ? '0 : depth_fail_row_planes_q)
          | (MAX_PLANES'(row_fails) << line_end_plane_q);
    end
  end

  // 3D erasure peeling
  logic depth_checks_done;
  logic depth_erasure_overload;
  logic [MAX_3D_N-1:0] depth_dead_rows;
  logic [MAX_3D_N-1:0] depth_dead_cols;
  logic [MAX_PLANES-1:0] depth_dead_planes;
  line_count_t depth_dead_row_count;
  line_count_t depth_dead_col_count;
  line_count_t depth_dead_depth_count;

  vx_formatter_peel u_peel (
      .clk(clk),
      .rst_n(rst_n),
      .row_code(row_code),
      .col_code(col_code),
      .col_short(col_short),
      .depth_code(depth_code),
      .depth_short(depth_short),
      .column_mask(column_mask_q[MAX_3D_N-1:0]),
      .line_end(line_end_q && depth_en),
      .line_end_first(line_end_first_q),
      .line_end_plane(line_end_plane_q),
      .line_end_row(line_end_row_q[$clog2(MAX_3D_N)-1:0]),
      .line_end_flat(line_end_flat_q),
      .line_heavy(line_end_heavy),
      .line_erased(line_end_erased),
      .block_final(final_q && depth_en),
      .checks_done(depth_checks_done),
      .erasure_overload(depth_erasure_overload),
      .dead_rows(depth_dead_rows),
      .dead_cols(depth_dead_cols),
      .dead_planes(depth_dead_planes),
      .dead_row_count(depth_dead_row_count),
      .dead_col_count(depth_dead_col_count),
      .dead_depth_count(depth_dead_depth_count)
  );

  // verdict of the block
  // A 2D block reports exactly the released fields, and 0 in the 3D ones.
  always_comb begin
    checks_done = plane_checks_done;
    erasure_overload = plane_erasure_overload;
    row_valid = plane_row_valid;
    col_valid = plane_col_valid;
    dead_rows = plane_dead_rows;
    dead_cols = plane_dead_cols;
    fail_planes = '0;
    dead_planes = '0;
    fail_rows = '0;
    fail_cols = '0;
    fail_depth = '0;
    dead_row_count = '0;
    dead_col_count = '0;
    dead_depth_count = '0;
    if (depth_en) begin
      checks_done = depth_checks_done;
      erasure_overload = depth_erasure_overload;
      row_valid = MAX_N'(~depth_fail_row_map_q) & row_mask_q;
      col_valid = MAX_N'(~depth_fail_col_map) & column_mask_q;
      dead_rows = MAX_N'(depth_dead_rows);
      dead_cols = MAX_N'(depth_dead_cols);
      fail_planes = depth_fail_row_planes_q | depth_fail_col_planes;
      dead_planes = depth_dead_planes;
      fail_rows = depth_fail_rows_q;
      fail_cols = depth_fail_cols;
      fail_depth = depth_fail_depth;
      dead_row_count = depth_dead_row_count;
      dead_col_count = depth_dead_col_count;
      dead_depth_count = depth_dead_depth_count;
    end
  end

`ifndef SYNTHESIS
  a_block_starts_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_block_first |-> beat_line_first && beat_first_line);

  a_last_beat_ends_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_block_last |-> beat_line_last);

  logic [3:0] last_beat_index;

  assign last_beat_index = 4'((line_words(row_code, row_short) - 1) >> 1);

  a_beat_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_index <= last_beat_index
      && beat_line_last == (beat_index == last_beat_index));

  a_code_settings_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_end_q || final_q |-> row_mask_q == line_mask(
      col_code, col_short
  ) && column_mask_q == line_mask(
      row_code, row_short
  ) && 32'(last_row_q) + 1 == line_n(
      col_code, col_short
  ) && row_code_t2_q == (row_code == CODE_N256) && col_code_t2_q == (col_code == CODE_N256));

  a_no_beat_while_finishing :
  assert property (@(posedge clk) disable iff (!rst_n) final_q |-> !beat_valid);

  a_listed_rows_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_q && row_only |-> row_list != '0 && (row_list & ~row_mask_q) == '0);

  a_row_only_results :
  assert property (@(posedge clk) disable iff (!rst_n)
      checks_done && row_only |-> col_valid == '1 && (row_valid | row_list) == '1
      && dead_cols == '0 && !erasure_overload && (dead_rows & ~row_list) == '0);

  // no column or depth-line work in a row-only block
  logic column_work;
  logic row_only_idle_q;

  assign column_work = u_syndromes.column_write != '0 || u_erasures.bitmap_write
      || u_erasures.heavy_write || u_erasures.stuck_write || u_erasures.group_write
      || u_erasures.mask_enable || depth_en && (beat_valid || line_end_q || final_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_only_idle_q <= 1'b0;
    end else if (beat_valid && beat_block_first) begin
      row_only_idle_q <= row_only && !column_work;
    end else if (column_work) begin
      row_only_idle_q <= 1'b0;
    end
  end

  c_row_only_columns_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      checks_done && row_only && row_only_idle_q && !column_work);
`endif

endmodule
