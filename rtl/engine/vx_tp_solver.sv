module vx_tp_solver (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            in_valid,
    input  vx_pkg::code_e                                   in_code,
    input  vx_pkg::short_t                                  in_shortening,
    input  logic                    [                  7:0] in_s1,
    input  logic                    [                  7:0] in_s3,
    input  logic                    [vx_pkg::PATTERN_W-1:0] in_index,
    input  logic                                            in_last,
    input  logic                                            in_parity,
    output logic                                            out_valid,
    output vx_pkg::pattern_result_t                         out_result
);

  import vx_pkg::*;

  localparam int unsigned GF_W = 8;
  localparam int unsigned FIELD_SIZE = 1 << GF_W;
  localparam int unsigned NUM_CODES = 4;
  localparam int unsigned T2_M = 8;

  typedef logic [GF_W-1:0] element_t;
  typedef element_t [FIELD_SIZE-1:0] field_table_t;
  typedef logic [FIELD_SIZE-1:0][GF_W:0] root_table_t;
  typedef pos_t [NUM_CODES-1:0][FIELD_SIZE-1:0] position_table_t;
  typedef element_t [GF_W-1:0] basis_t;

  // constant tables
  function automatic field_table_t build_antilog(int unsigned m);
    field_table_t antilog;
    element_t value;
    antilog = '0;
    value   = 8'd1;
    for (int unsigned e = 0; e < (1 << m) - 1; e++) begin
      antilog[e] = value;
      value = gf_mul_x(value, m);
    end
    return antilog;
  endfunction

  function automatic field_table_t build_inverse();
    field_table_t antilog;
    field_table_t inverse;
    antilog = build_antilog(T2_M);
    inverse = '0;
    for (int unsigned e = 0; e < FIELD_SIZE - 1; e++) begin
      inverse[antilog[e]] = antilog[(FIELD_SIZE-1-e)%(FIELD_SIZE-1)];
    end
    return inverse;
  endfunction

  // Entry c holds a found flag and the root of y^2 + y = c with bit 0 clear.
  // The other root is that value plus 1.
  function automatic root_table_t build_roots();
    root_table_t roots;
    element_t y;
    roots = '0;
    for (int unsigned i = 0; i < FIELD_SIZE / 2; i++) begin
      y = element_t'(2 * i);
      roots[gf_mul(y, y, T2_M)^y] = {1'b1, y};
    end
    return roots;
  endfunction

  function automatic position_table_t build_positions();
    position_table_t positions;
    field_table_t antilog;
    int unsigned n;
    positions = '0;
    for (int c = 0; c < NUM_CODES - 1; c++) begin
      n = code_n(code_e'(c));
      antilog = build_antilog(code_m(code_e'(c)));
      for (int unsigned e = 0; e < n - 1; e++) begin
        positions[c][antilog[e]] = pos_t'(n - 2 - e);
      end
    end
    return positions;
  endfunction

  function automatic basis_t build_square_basis();
    basis_t basis;
    for (int unsigned i = 0; i < GF_W; i++) begin
      basis[i] = gf_alpha_pow(2 * i, T2_M);
    end
    return basis;
  endfunction

  localparam field_table_t INVERSE = build_inverse();
  localparam root_table_t ROOTS = build_roots();
  localparam position_table_t POSITIONS = build_positions();
  localparam basis_t SQUARE_BASIS = build_square_basis();

  typedef struct packed {
    code_e code;
    short_t shortening;
    logic [PATTERN_W-1:0] index;
    logic last;
    logic parity;
  } meta_t;

  meta_t in_meta;
  assign in_meta = '{
          code: in_code,
          shortening: in_shortening,
          index: in_index,
          last: in_last,
          parity: in_parity
      };

  // stage 1: cube of s1
  element_t s1_square;
  element_t s1_cube;

  always_comb begin
    s1_square = '0;
    for (int i = 0; i < GF_W; i++) begin
      if (in_s1[i]) begin
        s1_square = s1_square ^ SQUARE_BASIS[i];
      end
    end
    s1_cube = gf_mul(in_s1, s1_square, T2_M);
  end

  logic cube_valid;
  meta_t cube_meta;
  element_t cube_s1;
  element_t cube_s3;
  element_t cube_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cube_valid <= 1'b0;
    end else begin
      cube_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      cube_meta  <= in_meta;
      cube_s1    <= in_s1;
      cube_s3    <= in_s3;
      cube_value <= s1_cube;
    end
  end

  // stage 2: c = s3 / s1^3 + 1
  element_t quotient;
  assign quotient = gf_mul(cube_s3, INVERSE[cube_value], T2_M);

  logic ratio_valid;
  meta_t ratio_meta;
  element_t ratio_s1;
  element_t ratio_c;
  logic ratio_s1_zero;
  logic ratio_s3_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_valid <= 1'b0;
    end else begin
      ratio_valid <= cube_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cube_valid) begin
      ratio_meta    <= cube_meta;
      ratio_s1      <= cube_s1;
      ratio_c       <= quotient ^ 8'd1;
      ratio_s1_zero <= cube_s1 == '0;
      ratio_s3_zero <= cube_s3 == '0;
    end
  end

  // stage 3: quadratic root and locators
  logic root_found;
  element_t root;
  element_t locator_product;
  logic solve_ok;
  logic [1:0] solve_count;
  element_t solve_locator0;
  element_t solve_locator1;

  assign {root_found, root} = ROOTS[ratio_c];
  assign locator_product = gf_mul(ratio_s1, root, T2_M);

  always_comb begin
    solve_ok = 1'b1;
    solve_count = 2'd0;
    solve_locator0 = ratio_s1;
    solve_locator1 = locator_product ^ ratio_s1;
    if (ratio_meta.code != CODE_N256) begin
      solve_count = ratio_s1_zero ? 2'd0 : 2'd1;
    end else if (ratio_s1_zero) begin
      solve_ok = ratio_s3_zero;
    end else if (ratio_c == '0) begin
      solve_count = 2'd1;
    end else if (root_found) begin
      solve_count = 2'd2;
      solve_locator0 = locator_product;
    end else begin
      solve_ok = 1'b0;
    end
  end

  logic locate_valid;
  meta_t locate_meta;
  logic locate_ok;
  logic [1:0] locate_count;
  element_t locate_locator0;
  element_t locate_locator1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locate_valid <= 1'b0;
    end else begin
      locate_valid <= ratio_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ratio_valid) begin
      locate_meta     <= ratio_meta;
      locate_ok       <= solve_ok;
      locate_count    <= solve_count;
      locate_locator0 <= solve_locator0;
      locate_locator1 <= solve_locator1;
    end
  end

  // stage 4: positions
  // A locator of a shortened line can name one of the dropped leading
  // positions of the parent code, which fails the pattern.
  pattern_result_t result_next;
  logic [1:0] locator_used;
  pos_t [1:0] parent_pos;
  logic [1:0] dropped;
  logic in_range;

  always_comb begin
    locator_used[0] = locate_count != 2'd0;
    locator_used[1] = locate_count == 2'd2;
    parent_pos[0]   = POSITIONS[locate_meta.code][locate_locator0];
    parent_pos[1]   = POSITIONS[locate_meta.code][locate_locator1];
    for (int c = 0; c < 2; c++) begin
      dropped[c] = locator_used[c] && parent_pos[c][POS_W-1:3] < locate_meta.shortening;
    end
    in_range = dropped == 2'b00;

    result_next.index = locate_meta.index;
    result_next.last = locate_meta.last;
    result_next.ok = locate_ok && in_range;
    result_next.corr_valid = in_range ? locator_used : 2'b00;
    for (int c = 0; c < 2; c++) begin
      result_next.corr_pos[c] = {
        parent_pos[c][POS_W-1:3] - locate_meta.shortening, parent_pos[c][2:0]
      };
    end
    result_next.ext_changed = locate_meta.parity ^ locate_count[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= locate_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (locate_valid) begin
      out_result <= result_next;
    end
  end

`ifndef SYNTHESIS
  a_failure_has_no_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_result.ok |-> out_result.corr_valid == 2'b00);

  a_slot0_filled_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_result.corr_valid[1] |-> out_result.corr_valid[0]);

  a_corrections_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_result.corr_valid[1] |-> out_result.corr_pos[0] != out_result.corr_pos[1]);

  code_e  result_code;
  short_t result_shortening;

  always_ff @(posedge clk) begin
    if (locate_valid) begin
      result_code <= locate_meta.code;
      result_shortening <= locate_meta.shortening;
    end
  end

  a_correction_inside_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_result.corr_valid[0] |-> int'(out_result.corr_pos[0]) <= line_n(
      result_code, result_shortening
  ) - 2 && (!out_result.corr_valid[1] || int'(out_result.corr_pos[1]) <= line_n(
      result_code, result_shortening
  ) - 2))
  else $error("vx_engine: correction outside the shortened line");

  a_unshortened_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      locate_valid && locate_meta.shortening == '0 |-> in_range);

  a_t1_never_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      locate_valid && locate_meta.code != CODE_N256 |-> locate_ok && locate_count != 2'd2);
`endif

endmodule
