module vx_formatter_syndromes (
    input  logic                               clk,
    input  logic                               rst_n,
    input  vx_pkg::code_e                      row_code,
    input  vx_pkg::code_e                      col_code,
    input  logic                               row_odd_words,
    input  vx_pkg::short_t                     col_short,
    input  logic                               row_only,
    input  logic                               beat_valid,
    input  logic           [              3:0] beat_index,
    input  vx_pkg::pos_t                       beat_row,
    input  logic                               beat_first_line,
    input  logic                               beat_line_first,
    input  logic                               beat_line_last,
    input  logic           [             15:0] beat_hard,
    input  logic                               row_code_t2,
    input  logic                               col_code_t2,
    output logic                               line_codeword,
    output logic           [vx_pkg::MAX_N-1:0] column_codeword
);

  import vx_pkg::*;

  localparam int unsigned LANES_IN = 16;
  localparam int unsigned GF_W = 8;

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
  // nothing to the syndromes or the parities.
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
    half_beat = beat_line_last && row_odd_words;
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

  // Beats of a row-only block leave the column accumulators alone. row_only
  // is a descriptor register, so the enables stay off the stream inputs.
  logic column_valid;
  logic [MAX_N-1:0] column_write;
  element_t [MAX_N-1:0] col_s1_q;
  element_t [MAX_N-1:0] col_s3_q;
  logic [MAX_N-1:0] col_parity_q;

  assign column_valid = beat_valid && !row_only;

  for (genvar c = 0; c < MAX_N; c++) begin : g_column
    assign column_write[c] = column_valid && beat_index == 4'(c / LANES_IN);

    always_ff @(posedge clk) begin
      if (column_write[c]) begin
        col_s1_q[c] <= (beat_hard[c%LANES_IN] ? column_entry[GF_W-1:0] : '0)
            ^ (beat_first_line ? '0 : col_s1_q[c]);
        col_s3_q[c] <= (beat_hard[c%LANES_IN] ? column_entry[2*GF_W-1:GF_W] : '0)
            ^ (beat_first_line ? '0 : col_s3_q[c]);
        col_parity_q[c] <= beat_hard[c%LANES_IN] ^ (beat_first_line ? 1'b0 : col_parity_q[c]);
      end
    end
  end

  // codewords
  assign line_codeword = row_s1_q == '0 && (!row_code_t2 || row_s3_q == '0) && !row_parity_q;

  always_comb begin
    for (int c = 0; c < MAX_N; c++) begin
      column_codeword[c] = col_s1_q[c] == '0 && (!col_code_t2 || col_s3_q[c] == '0)
          && !col_parity_q[c];
    end
  end

`ifndef SYNTHESIS
  // the column table is read at row + s, which stays inside the parent code
  a_row_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> 32'(beat_row) < line_n(
      col_code, col_short
  ) && 32'(column_index) < code_n(
      col_code
  ));

  a_row_only_columns_idle :
  assert property (@(posedge clk) disable iff (!rst_n) row_only |-> column_write == '0 ##1 $stable(
      col_s1_q
  ) && $stable(
      col_s3_q
  ) && $stable(
      col_parity_q
  ))
  else $error("vx_formatter_syndromes: column accumulator written in a row-only block");
`endif

endmodule
