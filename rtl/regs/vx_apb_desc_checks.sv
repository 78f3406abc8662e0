module vx_apb_desc_checks (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // the interleave of the pushed descriptors is this block's own output
    /* verilator lint_off UNUSEDSIGNAL */
    input  vx_pkg::dec_desc_t                            dec_push_desc,
    input  vx_pkg::enc_desc_t                            enc_push_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [       vx_pkg::POS_W-1:0] dec_staged_stride,
    input  logic              [       vx_pkg::POS_W-1:0] dec_staged_offset,
    input  logic              [       vx_pkg::POS_W-1:0] enc_staged_stride,
    input  logic              [       vx_pkg::POS_W-1:0] enc_staged_offset,
    output logic                                         dec_invalid,
    output logic                                         enc_invalid,
    output logic              [       vx_pkg::POS_W-1:0] dec_stride,
    output logic              [       vx_pkg::POS_W-1:0] dec_offset,
    output logic              [       vx_pkg::POS_W-1:0] enc_stride,
    output logic              [       vx_pkg::POS_W-1:0] enc_offset,
    output logic              [vx_pkg::PLANE_STEP_W-1:0] dec_stride_planes,
    output logic              [vx_pkg::PLANE_STEP_W-1:0] dec_offset_planes,
    output logic              [vx_pkg::PLANE_STEP_W-1:0] enc_stride_planes,
    output logic              [vx_pkg::PLANE_STEP_W-1:0] enc_offset_planes
);

  localparam int unsigned WORDS_W = 6;
  localparam int unsigned MAP_BYTES = vx_pkg::MAX_N / 8;
  localparam int unsigned REDUCED_W = vx_pkg::PLANE_STEP_W + vx_pkg::POS_W;

  // largest word count of a 3D dimension, and of the product of all three
  localparam int unsigned MAX_3D_WORDS = vx_pkg::MAX_3D_N / vx_pkg::LANES;
  localparam int unsigned MAX_3D_WORD_PRODUCT = vx_pkg::BLOCK_POSITIONS / (vx_pkg::LANES ** 3);
  localparam int unsigned SMALL_WORDS_W = $clog2(MAX_3D_WORDS + 1);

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
  logic dec_depth_invalid;
  logic enc_depth_invalid;
  logic dec_size_refused_q;
  logic enc_size_refused_q;
  logic [WORDS_W-1:0] dec_column_words;
  logic [WORDS_W-1:0] enc_column_words;
  logic [WORDS_W-1:0] dec_column_words_q;
  logic [WORDS_W-1:0] enc_column_words_q;
  logic [REDUCED_W-1:0] dec_stride_q;
  logic [REDUCED_W-1:0] dec_offset_q;
  logic [REDUCED_W-1:0] enc_stride_q;
  logic [REDUCED_W-1:0] enc_offset_q;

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
  // and n_c' where they fit leaves the remainder, and the subtractions taken
  // form the quotient.
  function automatic logic [REDUCED_W-1:0] reduce_row(logic [vx_pkg::POS_W-1:0] value,
                                                      logic [WORDS_W-1:0] words);
    logic [10:0] remainder;
    logic [10:0] step;
    logic [vx_pkg::PLANE_STEP_W-1:0] quotient;
    remainder = 11'(value);
    quotient  = '0;
    for (int unsigned shift = 5; shift >= 3; shift--) begin
      step = 11'(words) << shift;
      quotient = quotient << 1;
      if (remainder >= step) begin
        remainder   = remainder - step;
        quotient[0] = 1'b1;
      end
    end
    return {quotient, remainder[vx_pkg::POS_W-1:0]};
  endfunction

  // A dimension of a 3D block is 32 to 64 positions, 4 to 8 words, so the
  // product of three narrow word counts decides the 65,536-position limit.
  function automatic logic size_refused(logic [WORDS_W-1:0] row_words,
                                        logic [WORDS_W-1:0] column_words,
                                        logic [WORDS_W-1:0] depth_words);
    logic [3*SMALL_WORDS_W-1:0] product;
    if (row_words > WORDS_W'(MAX_3D_WORDS) || column_words > WORDS_W'(MAX_3D_WORDS)
        || depth_words > WORDS_W'(MAX_3D_WORDS)) begin
      return 1'b1;
    end
    product = (3 * SMALL_WORDS_W)'(row_words[SMALL_WORDS_W-1:0])
        * (3 * SMALL_WORDS_W)'(column_words[SMALL_WORDS_W-1:0])
        * (3 * SMALL_WORDS_W)'(depth_words[SMALL_WORDS_W-1:0]);
    return product > (3 * SMALL_WORDS_W)'(MAX_3D_WORD_PRODUCT);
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

  // the column length of the cleared staging registers
  localparam logic [WORDS_W-1:0] RESET_COLUMN_WORDS = WORDS_W'(vx_pkg::line_words(
      vx_pkg::CODE_N64, '0
  ));

  // The interleave is reduced modulo n_c' in every cycle, from a column
  // length registered a cycle earlier to keep the code table out of the
  // subtractions. A staging write ends at least two cycles before the queue
  // takes a push (the push's setup and access phases), so the registers hold
  // the push's own values by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_column_words_q <= RESET_COLUMN_WORDS;
      enc_column_words_q <= RESET_COLUMN_WORDS;
      dec_stride_q <= '0;
      dec_offset_q <= '0;
      enc_stride_q <= '0;
      enc_offset_q <= '0;
    end else begin
      dec_column_words_q <= dec_column_words;
      enc_column_words_q <= enc_column_words;
      dec_stride_q <= reduce_row(dec_staged_stride, dec_column_words_q);
      dec_offset_q <= reduce_row(dec_staged_offset, dec_column_words_q);
      enc_stride_q <= reduce_row(enc_staged_stride, enc_column_words_q);
      enc_offset_q <= reduce_row(enc_staged_offset, enc_column_words_q);
    end
  end

  // a 2D block steps no planes
  assign dec_stride = dec_stride_q[vx_pkg::POS_W-1:0];
  assign dec_offset = dec_offset_q[vx_pkg::POS_W-1:0];
  assign enc_stride = enc_stride_q[vx_pkg::POS_W-1:0];
  assign enc_offset = enc_offset_q[vx_pkg::POS_W-1:0];
  assign dec_stride_planes = dec_push_desc.depth_en ? dec_stride_q[REDUCED_W-1-:vx_pkg::PLANE_STEP_W] : '0;
  assign dec_offset_planes = dec_push_desc.depth_en ? dec_offset_q[REDUCED_W-1-:vx_pkg::PLANE_STEP_W] : '0;
  assign enc_stride_planes = enc_push_desc.depth_en ? enc_stride_q[REDUCED_W-1-:vx_pkg::PLANE_STEP_W] : '0;
  assign enc_offset_planes = enc_push_desc.depth_en ? enc_offset_q[REDUCED_W-1-:vx_pkg::PLANE_STEP_W] : '0;

  // 3D size limit, registered like the map check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_size_refused_q <= 1'b0;
      enc_size_refused_q <= 1'b0;
    end else begin
      dec_size_refused_q <= size_refused(
          WORDS_W'(vx_pkg::line_words(
              dec_push_desc.row_code, dec_push_desc.row_short
          )),
          dec_column_words,
          WORDS_W'(vx_pkg::line_words(
              dec_push_desc.depth_code, dec_push_desc.depth_short))
      );
      enc_size_refused_q <= size_refused(
          WORDS_W'(vx_pkg::line_words(
              enc_push_desc.row_code, enc_push_desc.row_short
          )),
          enc_column_words,
          WORDS_W'(vx_pkg::line_words(
              enc_push_desc.depth_code, enc_push_desc.depth_short))
      );
    end
  end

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
  assign dec_stride_invalid = !dec_push_desc.row_only && (stride_refused(
      dec_staged_stride, dec_push_desc.col_code, dec_push_desc.col_short
  ) || dec_push_desc.depth_en && stride_refused(
      dec_staged_stride, dec_push_desc.depth_code, dec_push_desc.depth_short
  ));
  assign enc_stride_invalid = stride_refused(
      enc_staged_stride, enc_push_desc.col_code, enc_push_desc.col_short
  ) || enc_push_desc.depth_en && stride_refused(
      enc_staged_stride, enc_push_desc.depth_code, enc_push_desc.depth_short
  );

  // third dimension
  assign dec_depth_invalid = dec_push_desc.depth_en && (dec_push_desc.row_only || short_refused(
      dec_push_desc.depth_code, dec_push_desc.depth_short
  ) || dec_size_refused_q);
  assign enc_depth_invalid = enc_push_desc.depth_en && (short_refused(
      enc_push_desc.depth_code, enc_push_desc.depth_short
  ) || enc_size_refused_q);

  assign dec_invalid = (dec_push_desc.row_code == vx_pkg::CODE_RESERVED) ||
      (dec_push_desc.col_code == vx_pkg::CODE_RESERVED) ||
      (dec_push_desc.p < vx_pkg::P_W'(vx_pkg::MIN_P)) ||
      (dec_push_desc.p > vx_pkg::P_W'(vx_pkg::MAX_LRP)) ||
      (dec_push_desc.reduced_p < vx_pkg::P_W'(vx_pkg::MIN_P)) ||
      (dec_push_desc.reduced_p > dec_push_desc.p) ||
      (dec_push_desc.max_half_iters > vx_pkg::HALF_ITER_W'(vx_pkg::MAX_HALF_ITERS)) ||
      dec_short_invalid || dec_stride_invalid || dec_row_only_invalid || dec_depth_invalid;
  assign enc_invalid = (enc_push_desc.row_code == vx_pkg::CODE_RESERVED) ||
      (enc_push_desc.col_code == vx_pkg::CODE_RESERVED) || enc_short_invalid || enc_stride_invalid
      || enc_depth_invalid;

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

  // the registers lag the staging by two cycles
  dec_reduced_below_rows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      dec_layout_accepted, 2
  ) && $stable(
      {dec_push_desc.col_code, dec_push_desc.col_short}
  ) && $past(
      $stable({dec_push_desc.col_code, dec_push_desc.col_short})
  ) |-> 32'(dec_stride) < dec_column_length && 32'(dec_offset) < dec_column_length)
  else $error("vx_apb_desc_checks: decoder interleave not reduced modulo n_c'");

  enc_reduced_below_rows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      enc_layout_accepted, 2
  ) && $stable(
      {enc_push_desc.col_code, enc_push_desc.col_short}
  ) && $past(
      $stable({enc_push_desc.col_code, enc_push_desc.col_short})
  ) |-> 32'(enc_stride) < enc_column_length && 32'(enc_offset) < enc_column_length)
  else $error("vx_apb_desc_checks: encoder interleave not reduced modulo n_c'");

  // the quotient and remainder give back the staged value
  dec_reduced_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      dec_layout_accepted, 2
  ) && $stable(
      {dec_push_desc.col_code, dec_push_desc.col_short, dec_staged_stride}
  ) && $past(
      $stable({dec_push_desc.col_code, dec_push_desc.col_short, dec_staged_stride})
  ) |-> 32'(dec_stride_q[REDUCED_W-1-:vx_pkg::PLANE_STEP_W]) * dec_column_length +
      32'(dec_stride) == 32'(dec_staged_stride))
  else $error("vx_apb_desc_checks: decoder stride quotient differs from the staged stride");
`endif

endmodule
