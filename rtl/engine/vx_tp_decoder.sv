module vx_tp_decoder (
    input  logic                                          clk_a,
    input  logic                                          clk_b,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    input  logic                                          in_first,
    input  logic                                          in_last,
    // read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    [  vx_pkg::POS_W-4:0] in_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  vx_pkg::code_e                                 in_code,
    input  logic                    [  vx_pkg::LANES-1:0] in_hard,
    output logic                                          base_valid,
    output vx_pkg::syndrome_t                             base_syndrome,
    input  logic                                          pattern_start,
    input  vx_pkg::code_e                                 pattern_code,
    input  logic                    [    vx_pkg::P_W-1:0] pattern_p,
    input  vx_pkg::short_t                                pattern_shortening,
    input  vx_pkg::syndrome_t                             pattern_base,
    input  vx_pkg::pos_t            [vx_pkg::MAX_LRP-1:0] pattern_lrp,
    output logic                                          result_valid,
    output vx_pkg::pattern_result_t                       result
);

  import vx_pkg::*;

  localparam int unsigned GF_W = 8;
  localparam int unsigned NUM_CODES = 4;
  localparam int unsigned T2_M = 8;

  typedef logic [GF_W-1:0] element_t;
  typedef element_t [NUM_CODES-1:0][MAX_N-1:0] contribution_table_t;

  // contribution of every position to s1
  // Position n-1 and the positions of unused codes contribute zero, so a
  // flip of the extension bit drops out of the syndromes.
  function automatic contribution_table_t build_contributions();
    contribution_table_t table_out;
    element_t [MAX_N-1:0] antilog;
    element_t value;
    int unsigned n;
    int unsigned m;
    table_out = '0;
    for (int c = 0; c < NUM_CODES - 1; c++) begin
      n = code_n(code_e'(c));
      m = code_m(code_e'(c));
      antilog = '0;
      value = 8'd1;
      for (int unsigned e = 0; e < n - 1; e++) begin
        antilog[e] = value;
        value = gf_mul_x(value, m);
      end
      for (int unsigned j = 0; j < n - 1; j++) begin
        table_out[c][j] = antilog[n-2-j];
      end
    end
    return table_out;
  endfunction

  localparam contribution_table_t CONTRIBUTION_S1 = build_contributions();

  // contribution of every position to s3, for the t=2 code only
  function automatic element_t [MAX_N-1:0] build_cube_contributions();
    element_t [MAX_N-1:0] table_out;
    element_t value;
    for (int unsigned j = 0; j < MAX_N; j++) begin
      value = CONTRIBUTION_S1[CODE_N256][j];
      table_out[j] = gf_mul(gf_mul(value, value, T2_M), value, T2_M);
    end
    return table_out;
  endfunction

  localparam element_t [MAX_N-1:0] CONTRIBUTION_S3 = build_cube_contributions();

  // horner constants for s1 (q = 1) and s3 (q = 3)
  typedef element_t [NUM_CODES-1:0] code_constant_t;
  typedef element_t [NUM_CODES-1:0][LANES-1:0] lane_constant_t;

  function automatic code_constant_t build_code_constants(int unsigned power, logic inverse);
    code_constant_t constants;
    int unsigned m;
    constants = '0;
    for (int c = 0; c < NUM_CODES - 1; c++) begin
      m = code_m(code_e'(c));
      if (inverse) begin
        constants[c] = gf_alpha_pow((1 << m) - 1 - power, m);
      end else begin
        constants[c] = gf_alpha_pow(power * LANES, m);
      end
    end
    return constants;
  endfunction

  function automatic lane_constant_t build_lane_constants(int unsigned power);
    lane_constant_t constants;
    int unsigned m;
    constants = '0;
    for (int c = 0; c < NUM_CODES - 1; c++) begin
      m = code_m(code_e'(c));
      for (int unsigned l = 0; l < LANES; l++) begin
        constants[c][l] = gf_alpha_pow(power * (LANES - 1 - l), m);
      end
    end
    return constants;
  endfunction

  localparam code_constant_t STEP_S1 = build_code_constants(1, 1'b0);
  localparam code_constant_t STEP_S3 = build_code_constants(3, 1'b0);
  localparam code_constant_t UNSCALE_S1 = build_code_constants(1, 1'b1);
  localparam code_constant_t UNSCALE_S3 = build_code_constants(3, 1'b1);
  localparam lane_constant_t LANE_S1 = build_lane_constants(1);
  localparam lane_constant_t LANE_S3 = build_lane_constants(3);

  function automatic element_t horner_step(element_t value, logic [LANES-1:0] hard, element_t step,
                                           element_t [LANES-1:0] lane_term, int unsigned m);
    element_t next;
    next = gf_mul(value, step, m);
    for (int l = 0; l < LANES; l++) begin
      if (hard[l]) begin
        next = next ^ lane_term[l];
      end
    end
    return next;
  endfunction

  // intake register, on the stage A clock
  logic intake_valid;
  logic intake_first;
  logic intake_last;
  code_e intake_code;
  logic [LANES-1:0] intake_hard;

  always_ff @(posedge clk_a or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
    end else begin
      intake_valid <= in_valid;
    end
  end

  always_ff @(posedge clk_a) begin
    if (in_valid) begin
      intake_first <= in_first;
      intake_last  <= in_last;
      intake_hard  <= in_hard;
      if (in_first) begin
        intake_code <= in_code;
      end
    end
  end

  // base syndrome by horner's rule
  // The running sums weight position j by alpha^(q(n-1-j)), which counts the
  // extension bit with weight 1. The last beat removes it and scales by
  // alpha^(-q).
  element_t horner_s1;
  element_t horner_s3;
  logic horner_parity;
  element_t horner_s1_next;
  element_t horner_s3_next;
  logic horner_parity_next;
  element_t line_s1;
  element_t line_s3;
  element_t ext_term;

  always_comb begin
    horner_s1_next = '0;
    line_s1 = '0;
    ext_term = element_t'(intake_hard[LANES-1]);
    for (int c = 0; c < NUM_CODES - 1; c++) begin
      if (intake_code == code_e'(c)) begin
        horner_s1_next = horner_step(intake_first ? '0 : horner_s1, intake_hard, STEP_S1[c],
                                     LANE_S1[c], code_m(code_e'(c)));
        line_s1 = gf_mul(horner_s1_next ^ ext_term, UNSCALE_S1[c], code_m(code_e'(c)));
      end
    end

    horner_s3_next = horner_step(intake_first ? '0 : horner_s3, intake_hard, STEP_S3[CODE_N256],
                                 LANE_S3[CODE_N256], T2_M);
    line_s3 = '0;
    if (intake_code == CODE_N256) begin
      line_s3 = gf_mul(horner_s3_next ^ ext_term, UNSCALE_S3[CODE_N256], T2_M);
    end

    horner_parity_next = (intake_first ? 1'b0 : horner_parity) ^ (^intake_hard);
  end

  always_ff @(posedge clk_a) begin
    if (intake_valid) begin
      horner_s1 <= horner_s1_next;
      horner_s3 <= horner_s3_next;
      horner_parity <= horner_parity_next;
    end
  end

  always_ff @(posedge clk_a or negedge rst_n) begin
    if (!rst_n) begin
      base_valid <= 1'b0;
    end else begin
      base_valid <= intake_valid && intake_last;
    end
  end

  always_ff @(posedge clk_a) begin
    if (intake_valid && intake_last) begin
      base_syndrome.s1 <= line_s1;
      base_syndrome.s3 <= line_s3;
      base_syndrome.parity <= horner_parity_next;
      base_syndrome.ext_bit <= intake_hard[LANES-1];
    end
  end

  // pattern start register, on the stage B clock
  // The contributions of the least reliable positions are looked up here,
  // one cycle ahead of the line context, because the lookup and the cube
  // together do not fit one cycle.
  // The positions come moved up by the shortening, so the parent code's
  // tables and extension position serve a shortened line as well.
  logic start_valid;
  code_e start_code;
  short_t start_shortening;
  logic [P_W-1:0] start_p;
  element_t start_s1;
  element_t start_s3;
  logic start_parity;
  element_t [MAX_LRP-1:0] start_lrp_s1;
  element_t [MAX_LRP-1:0] start_lrp_s3;
  logic [MAX_LRP-1:0] start_below_ext;
  logic unused_base_ext_bit;
  pos_t ext_position;

  assign unused_base_ext_bit = pattern_base.ext_bit;
  assign ext_position = pos_t'(code_n(pattern_code) - 1);

  always_ff @(posedge clk_b or negedge rst_n) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
    end else begin
      start_valid <= pattern_start;
    end
  end

  always_ff @(posedge clk_b) begin
    if (pattern_start) begin
      start_code <= pattern_code;
      start_shortening <= pattern_shortening;
      start_p <= pattern_p;
      start_s1 <= pattern_base.s1;
      start_s3 <= pattern_base.s3;
      start_parity <= pattern_base.parity;
      for (int k = 0; k < MAX_LRP; k++) begin
        start_lrp_s1[k] <= CONTRIBUTION_S1[pattern_code][pattern_lrp[k]];
        start_lrp_s3[k] <= (pattern_code == CODE_N256) ? CONTRIBUTION_S3[pattern_lrp[k]] : '0;
        start_below_ext[k] <= pattern_lrp[k] != ext_position;
      end
    end
  end

  // line context with the contribution of each least reliable position
  logic issue_active;
  logic [PATTERN_W-1:0] issue_index;
  logic [PATTERN_W-1:0] issue_last_index;
  code_e issue_code;
  short_t issue_shortening;
  element_t issue_base_s1;
  element_t issue_base_s3;
  logic issue_base_parity;
  element_t [MAX_LRP-1:0] issue_s1;
  element_t [MAX_LRP-1:0] issue_s3;
  logic [MAX_LRP-1:0] issue_below_ext;

  always_ff @(posedge clk_b or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_index  <= '0;
    end else if (start_valid) begin
      issue_active <= 1'b1;
      issue_index  <= '0;
    end else if (issue_active) begin
      issue_active <= issue_index != issue_last_index;
      issue_index  <= issue_index + 1'b1;
    end
  end

  always_ff @(posedge clk_b) begin
    if (start_valid) begin
      issue_last_index <= PATTERN_W'((1 << start_p) - 1);
      issue_code <= start_code;
      issue_shortening <= start_shortening;
      issue_base_s1 <= start_s1;
      issue_base_s3 <= start_s3;
      issue_base_parity <= start_parity;
      issue_s1 <= start_lrp_s1;
      issue_s3 <= start_lrp_s3;
      issue_below_ext <= start_below_ext;
    end
  end

  // pattern syndrome
  element_t pattern_s1;
  element_t pattern_s3;
  logic pattern_parity;

  always_comb begin
    pattern_s1 = issue_base_s1;
    pattern_s3 = issue_base_s3;
    pattern_parity = issue_base_parity;
    for (int k = 0; k < MAX_LRP; k++) begin
      if (issue_index[k]) begin
        pattern_s1 = pattern_s1 ^ issue_s1[k];
        pattern_s3 = pattern_s3 ^ issue_s3[k];
        pattern_parity = pattern_parity ^ issue_below_ext[k];
      end
    end
  end

  logic solve_valid;
  code_e solve_code;
  short_t solve_shortening;
  element_t solve_s1;
  element_t solve_s3;
  logic [PATTERN_W-1:0] solve_index;
  logic solve_last;
  logic solve_parity;

  always_ff @(posedge clk_b or negedge rst_n) begin
    if (!rst_n) begin
      solve_valid <= 1'b0;
    end else begin
      solve_valid <= issue_active;
    end
  end

  always_ff @(posedge clk_b) begin
    if (issue_active) begin
      solve_code       <= issue_code;
      solve_shortening <= issue_shortening;
      solve_s1         <= pattern_s1;
      solve_s3         <= pattern_s3;
      solve_index      <= issue_index;
      solve_last       <= issue_index == issue_last_index;
      solve_parity     <= pattern_parity;
    end
  end

  vx_tp_solver u_solver (
      .clk          (clk_b),
      .rst_n        (rst_n),
      .in_valid     (solve_valid),
      .in_code      (solve_code),
      .in_shortening(solve_shortening),
      .in_s1        (solve_s1),
      .in_s3        (solve_s3),
      .in_index     (solve_index),
      .in_last      (solve_last),
      .in_parity    (solve_parity),
      .out_valid    (result_valid),
      .out_result   (result)
  );

`ifndef SYNTHESIS
  localparam int unsigned BASE_LATENCY = 2;
  localparam int unsigned SOLVER_LATENCY = 7;
  localparam int unsigned BEAT_W = POS_W - 3;

  logic [BEAT_W-1:0] previous_beat;
  logic [BASE_LATENCY-1:0] base_owed;
  logic [SOLVER_LATENCY-1:0] first_result_owed;
  logic next_result_owed;
  logic [PATTERN_W-1:0] previous_index;

  always_ff @(posedge clk_a) begin
    if (in_valid) begin
      previous_beat <= in_beat;
    end
  end

  always_ff @(posedge clk_a or negedge rst_n) begin
    if (!rst_n) begin
      base_owed <= '0;
    end else begin
      base_owed <= {base_owed[BASE_LATENCY-2:0], in_valid && in_last};
    end
  end

  always_ff @(posedge clk_b or negedge rst_n) begin
    if (!rst_n) begin
      first_result_owed <= '0;
      next_result_owed  <= 1'b0;
    end else begin
      first_result_owed <= {first_result_owed[SOLVER_LATENCY-2:0], pattern_start};
      next_result_owed  <= result_valid && !result.last;
    end
  end

  always_ff @(posedge clk_b) begin
    previous_index <= result.index;
  end

  // the running sums take the beats of a line in order
  a_beats_in_order :
  assert property (@(posedge clk_a) disable iff (!rst_n)
      in_valid && !in_first |-> in_beat == previous_beat + 1'b1);

  a_first_beat_zero :
  assert property (@(posedge clk_a) disable iff (!rst_n) in_valid && in_first |-> in_beat == '0);

  a_code_known :
  assert property (@(posedge clk_a) disable iff (!rst_n)
      in_valid && in_first |-> in_code != CODE_RESERVED);

  a_base_per_line :
  assert property (@(posedge clk_a) disable iff (!rst_n)
      base_owed[BASE_LATENCY-1] |-> base_valid);

  a_base_only_for_line :
  assert property (@(posedge clk_a) disable iff (!rst_n) base_valid |-> $past(
      in_valid && in_last, BASE_LATENCY
  ));

  a_pattern_settings_legal :
  assert property (@(posedge clk_b) disable iff (!rst_n)
      pattern_start |-> pattern_code != CODE_RESERVED
      && pattern_p >= P_W'(MIN_P) && pattern_p <= P_W'(MAX_LRP));

  // A start may come while the previous line still has two patterns to
  // issue, because its context loads two cycles later.
  a_start_not_early :
  assert property (@(posedge clk_b) disable iff (!rst_n)
      pattern_start |-> !start_valid
      && (!issue_active || {1'b0, issue_index} + 6'd2 > {1'b0, issue_last_index}));

  a_first_result :
  assert property (@(posedge clk_b) disable iff (!rst_n)
      first_result_owed[SOLVER_LATENCY-1] |-> result_valid && result.index == '0);

  a_results_consecutive :
  assert property (@(posedge clk_b) disable iff (!rst_n)
      next_result_owed |-> result_valid && result.index == previous_index + 1'b1);

  a_result_count :
  assert property (@(posedge clk_b) disable iff (!rst_n)
      result_valid && result.last |-> result.index == $past(
      issue_last_index, SOLVER_LATENCY - 2
  ));

  a_results_follow_start :
  assert property (@(posedge clk_b) disable iff (!rst_n) result_valid && result.index == '0 |-> $past(
      pattern_start, SOLVER_LATENCY
  ));
`endif

endmodule
