module vx_formatter_checks (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  vx_pkg::code_e                              row_code,
    input  vx_pkg::code_e                              col_code,
    input  vx_pkg::short_t                             row_short,
    input  vx_pkg::short_t                             col_short,
    input  logic                                       row_only,
    input  logic           [        vx_pkg::MAX_N-1:0] row_list,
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
  vx_formatter_erasures u_erasures (
      .clk(clk),
      .rst_n(rst_n),
      .row_code(row_code),
      .col_code(col_code),
      .row_only(row_only),
      .row_list(row_list),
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
      .checks_done(checks_done),
      .erasure_count(erasure_count),
      .erasure_overload(erasure_overload),
      .dead_rows(dead_rows),
      .dead_cols(dead_cols)
  );

  assign row_valid = row_valid_out_q;
  assign col_valid = col_valid_q;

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
`endif

endmodule
