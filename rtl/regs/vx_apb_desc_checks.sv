module vx_apb_desc_checks (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // the interleave of the pushed descriptors is this block's own output
    /* verilator lint_off UNUSEDSIGNAL */
    input  vx_pkg::dec_desc_t                     dec_push_desc,
    input  vx_pkg::enc_desc_t                     enc_push_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [vx_pkg::POS_W-1:0] dec_staged_stride,
    input  logic              [vx_pkg::POS_W-1:0] dec_staged_offset,
    input  logic              [vx_pkg::POS_W-1:0] enc_staged_stride,
    input  logic              [vx_pkg::POS_W-1:0] enc_staged_offset,
    output logic                                  dec_invalid,
    output logic                                  enc_invalid,
    output logic              [vx_pkg::POS_W-1:0] dec_stride,
    output logic              [vx_pkg::POS_W-1:0] dec_offset,
    output logic              [vx_pkg::POS_W-1:0] enc_stride,
    output logic              [vx_pkg::POS_W-1:0] enc_offset
);

  localparam int unsigned WORDS_W = 6;
  localparam int unsigned MAP_BYTES = vx_pkg::MAX_N / 8;

  // odd primes that can divide n_c'/8
  localparam int unsigned NUM_PRIMES = 10;

  typedef logic [NUM_PRIMES-1:0] factors_t;
  typedef factors_t [(1 << vx_pkg::POS_W)-1:0] stride_factors_t;
  typedef factors_t [(1 << (2 + vx_pkg::SHORT_W))-1:0] column_factors_t;

  logic dec_short_invalid;
  logic enc_short_invalid;
  logic dec_stride_invalid;
  logic enc_stride_invalid;
  logic dec_row_only_invalid;
  logic dec_map_refused_q;
  logic [WORDS_W-1:0] dec_column_words;
  logic [WORDS_W-1:0] enc_column_words;
  logic [vx_pkg::POS_W-1:0] dec_stride_q;
  logic [vx_pkg::POS_W-1:0] dec_offset_q;
  logic [vx_pkg::POS_W-1:0] enc_stride_q;
  logic [vx_pkg::POS_W-1:0] enc_offset_q;

  function automatic int unsigned odd_prime(int unsigned index);
    case (index)
      0: return 3;
      1: return 5;
      2: return 7;
      3: return 11;
      4: return 13;
      5: return 17;
      6: return 19;
      7: return 23;
      8: return 29;
      default: return 31;
    endcase
  endfunction

  function automatic factors_t odd_factors(int unsigned value);
    factors_t factors;
    for (int unsigned i = 0; i < NUM_PRIMES; i++) factors[i] = (value % odd_prime(i)) == 0;
    return factors;
  endfunction

  function automatic stride_factors_t stride_factor_table();
    stride_factors_t result;
    for (int unsigned stride = 0; stride < (1 << vx_pkg::POS_W); stride++) begin
      result[stride] = odd_factors(stride);
    end
    return result;
  endfunction

  // indexed by {code, shortening}, empty where the pair is refused anyway
  function automatic column_factors_t column_factor_table();
    column_factors_t result;
    vx_pkg::code_e   code;
    result = '0;
    for (int unsigned c = 0; c < 3; c++) begin
      code = vx_pkg::code_e'(c);
      for (int unsigned s = 0; s <= vx_pkg::short_max(code); s++) begin
        result[(c<<vx_pkg::SHORT_W)+s] = odd_factors(vx_pkg::line_words(code, vx_pkg::short_t'(s)));
      end
    end
    return result;
  endfunction

  localparam stride_factors_t STRIDE_FACTORS = stride_factor_table();
  localparam column_factors_t COLUMN_FACTORS = column_factor_table();

  function automatic logic short_refused(vx_pkg::code_e code, vx_pkg::short_t shortening);
    return shortening > vx_pkg::short_t'(vx_pkg::short_max(code));
  endfunction

  // n_c' is a multiple of 8, so an odd stride is coprime with it unless an
  // odd prime divides both the stride and n_c'/8
  function automatic logic stride_refused(logic [vx_pkg::POS_W-1:0] stride, vx_pkg::code_e code,
                                          vx_pkg::short_t shortening);
    return !stride[0] || |(STRIDE_FACTORS[stride] & COLUMN_FACTORS[{code, shortening}]);
  endfunction

  // n_c' is a multiple of 8, so the map is checked a byte at a time
  function automatic logic map_refused(logic [vx_pkg::MAX_N-1:0] map, logic [WORDS_W-1:0] words);
    logic [MAP_BYTES-1:0] byte_listed;
    logic above;
    above = 1'b0;
    for (int unsigned b = 0; b < MAP_BYTES; b++) begin
      byte_listed[b] = |map[8*b+:8];
      if (b >= 32'(words)) above = above || byte_listed[b];
    end
    return byte_listed == '0 || above;
  endfunction

  // Every value below 256 is under 8 n_c', so subtracting 4 n_c', 2 n_c'
  // and n_c' where they fit leaves the remainder.
  function automatic logic [vx_pkg::POS_W-1:0] reduce_row(logic [vx_pkg::POS_W-1:0] value,
                                                          logic [WORDS_W-1:0] words);
    logic [10:0] remainder;
    logic [10:0] step;
    remainder = 11'(value);
    for (int unsigned shift = 5; shift >= 3; shift--) begin
      step = 11'(words) << shift;
      if (remainder >= step) remainder = remainder - step;
    end
    return remainder[vx_pkg::POS_W-1:0];
  endfunction

  // interleave reduction
  // n_c'/8 of an accepted descriptor is 4 to 32. The cast keeps the low bits
  // of a refused shortening, whose reduced values are never pushed.
  assign dec_column_words = WORDS_W'(vx_pkg::line_words(
      dec_push_desc.col_code, dec_push_desc.col_short
  ));
  assign enc_column_words = WORDS_W'(vx_pkg::line_words(
      enc_push_desc.col_code, enc_push_desc.col_short
  ));

  // The interleave is reduced modulo n_c' in every cycle. The staging
  // registers are stable from the cycle before the access phase of a push,
  // so the registers hold the push's own values while the queue takes it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_stride_q <= '0;
      dec_offset_q <= '0;
      enc_stride_q <= '0;
      enc_offset_q <= '0;
    end else begin
      dec_stride_q <= reduce_row(dec_staged_stride, dec_column_words);
      dec_offset_q <= reduce_row(dec_staged_offset, dec_column_words);
      enc_stride_q <= reduce_row(enc_staged_stride, enc_column_words);
      enc_offset_q <= reduce_row(enc_staged_offset, enc_column_words);
    end
  end

  assign dec_stride = dec_stride_q;
  assign dec_offset = dec_offset_q;
  assign enc_stride = enc_stride_q;
  assign enc_offset = enc_offset_q;

  // refusals
  assign dec_short_invalid = short_refused(
      dec_push_desc.row_code, dec_push_desc.row_short
  ) || short_refused(
      dec_push_desc.col_code, dec_push_desc.col_short
  );
  assign enc_short_invalid = short_refused(
      enc_push_desc.row_code, enc_push_desc.row_short
  ) || short_refused(
      enc_push_desc.col_code, enc_push_desc.col_short
  );

  // The stride is checked as staged, because the reduced copy is only
  // registered at the end of the access phase. A row-only block has no
  // interleave, so its stride is not checked.
  assign dec_stride_invalid = !dec_push_desc.row_only && stride_refused(
      dec_staged_stride, dec_push_desc.col_code, dec_push_desc.col_short
  );
  assign enc_stride_invalid = stride_refused(
      enc_staged_stride, enc_push_desc.col_code, enc_push_desc.col_short
  );

  assign dec_invalid = (dec_push_desc.row_code == vx_pkg::CODE_RESERVED) ||
      (dec_push_desc.col_code == vx_pkg::CODE_RESERVED) ||
      (dec_push_desc.p < vx_pkg::P_W'(vx_pkg::MIN_P)) ||
      (dec_push_desc.p > vx_pkg::P_W'(vx_pkg::MAX_LRP)) ||
      (dec_push_desc.reduced_p < vx_pkg::P_W'(vx_pkg::MIN_P)) ||
      (dec_push_desc.reduced_p > dec_push_desc.p) ||
      (dec_push_desc.max_half_iters > vx_pkg::HALF_ITER_W'(vx_pkg::MAX_HALF_ITERS)) ||
      dec_short_invalid || dec_stride_invalid || dec_row_only_invalid;
  assign enc_invalid = (enc_push_desc.row_code == vx_pkg::CODE_RESERVED) ||
      (enc_push_desc.col_code == vx_pkg::CODE_RESERVED) || enc_short_invalid || enc_stride_invalid;

  // row-only refusals
  // The map check is registered in every cycle, like the interleave, to keep
  // its 256 bits out of the access cycle of a push. Its reset value is that
  // of the cleared map.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_map_refused_q <= 1'b1;
    end else begin
      dec_map_refused_q <= map_refused(dec_push_desc.row_map, dec_column_words);
    end
  end

  assign dec_row_only_invalid = dec_push_desc.row_only && (dec_push_desc.return_en ||
      dec_push_desc.max_half_iters > vx_pkg::HALF_ITER_W'(1) || dec_map_refused_q);

`ifndef SYNTHESIS
  int unsigned dec_column_length;
  int unsigned enc_column_length;
  logic dec_layout_accepted;
  logic enc_layout_accepted;

  assign dec_column_length = vx_pkg::line_n(dec_push_desc.col_code, dec_push_desc.col_short);
  assign enc_column_length = vx_pkg::line_n(enc_push_desc.col_code, enc_push_desc.col_short);
  assign dec_layout_accepted = !dec_short_invalid && dec_push_desc.col_code != vx_pkg::CODE_RESERVED;
  assign enc_layout_accepted = !enc_short_invalid && enc_push_desc.col_code != vx_pkg::CODE_RESERVED;

  dec_map_check_current :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      {dec_push_desc.row_map, dec_push_desc.col_code, dec_push_desc.col_short}
  ) |-> dec_map_refused_q == map_refused(
      dec_push_desc.row_map, dec_column_words
  ))
  else $error("vx_apb_desc_checks: registered map check differs from the staged map");

  // the registers lag the staging by one cycle
  dec_reduced_below_rows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      dec_layout_accepted
  ) && $stable(
      {dec_push_desc.col_code, dec_push_desc.col_short}
  ) |-> 32'(dec_stride_q) < dec_column_length && 32'(dec_offset_q) < dec_column_length)
  else $error("vx_apb_desc_checks: decoder interleave not reduced modulo n_c'");

  enc_reduced_below_rows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      enc_layout_accepted
  ) && $stable(
      {enc_push_desc.col_code, enc_push_desc.col_short}
  ) |-> 32'(enc_stride_q) < enc_column_length && 32'(enc_offset_q) < enc_column_length)
  else $error("vx_apb_desc_checks: encoder interleave not reduced modulo n_c'");
`endif

endmodule
