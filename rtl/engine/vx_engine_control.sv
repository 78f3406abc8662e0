module vx_engine_control
  import vx_pkg::*;
  import vx_engine_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 line_start_next,
    input  logic                 line_start,
    input  half_cfg_t            line_cfg,
    output line_info_t           info_a,
    output line_tag_t            skip_tag,
    // the skip decision reads the syndrome and the least reliability only
    /* verilator lint_off UNUSEDSIGNAL */
    input  intake_result_t       skip_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 start_b,
    output line_info_t           info_b,
    output logic                 start_c,
    output line_info_t           info_c,
    output logic                 start_d,
    output line_info_t           info_d,
    output logic           [3:0] stage_enable
);

  // line table
  logic [TIME_W-1:0] now;
  line_tag_t next_tag;
  logic [SOFT_RING_W-1:0] next_pos_base;
  logic [CANDIDATE_RING_W-1:0] next_candidate_base;
  logic [GROUP_W-1:0] next_group_base;
  logic [GROUP_W-1:0] group_sum;
  words_t start_words;
  window_t start_period;

  half_cfg_t line_cfg_table[NUM_LINE_TAGS];
  words_t words_table[NUM_LINE_TAGS];
  window_t period_table[NUM_LINE_TAGS];
  logic [TIME_W-1:0] time_table[NUM_LINE_TAGS];
  logic [SOFT_RING_W-1:0] pos_base_table[NUM_LINE_TAGS];
  logic [CANDIDATE_RING_W-1:0] candidate_base_table[NUM_LINE_TAGS];
  logic [GROUP_W-1:0] group_base_table[NUM_LINE_TAGS];
  logic [NUM_LINE_TAGS-1:0] eligible_table;
  logic [NUM_LINE_TAGS-1:0] skipped_table;

  assign start_words = line_word_count(line_cfg.code, line_cfg.shortening);
  assign start_period = stage_period(start_words, line_cfg.p);
  assign group_sum = next_group_base + line_groups(start_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      next_tag <= '0;
      next_pos_base <= '0;
      next_candidate_base <= '0;
      next_group_base <= '0;
    end else begin
      now <= now + 1'b1;
      if (line_start) begin
        next_tag <= next_tag + 1'b1;
        next_pos_base <= next_pos_base + SOFT_RING_W'({start_words, LANE_W'(0)});
        next_candidate_base <= next_candidate_base + CANDIDATE_RING_W'(1 << line_cfg.p);
        next_group_base <= (group_sum >= GROUP_W'(NUM_GROUPS)) ? group_sum - GROUP_W'(NUM_GROUPS) : group_sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_start) begin
      line_cfg_table[next_tag] <= line_cfg;
      words_table[next_tag] <= start_words;
      period_table[next_tag] <= start_period;
      time_table[next_tag] <= now;
      pos_base_table[next_tag] <= next_pos_base;
      candidate_base_table[next_tag] <= next_candidate_base;
      group_base_table[next_tag] <= next_group_base;
    end
  end

  always_comb begin
    info_a = '0;
    info_a.tag = next_tag;
    info_a.cfg = line_cfg;
    info_a.words = start_words;
    info_a.period = start_period;
    info_a.pos_base = next_pos_base;
    info_a.candidate_base = next_candidate_base;
    info_a.group_base = next_group_base;
  end

  // stage starts
  // Stage X of a line starts X periods after its line start. Lines reach
  // every stage in start order, so one pointer per stage names the next
  // line to start there.
  line_tag_t [NUM_STAGES-1:1] pointer;
  logic [NUM_STAGES-1:1] due;
  logic [NUM_STAGES-1:1] start_next;
  logic [NUM_STAGES-1:1] start_q;
  line_tag_t [NUM_STAGES-1:1] start_tag_q;
  logic skip_eligible;
  logic skip_now;
  /* verilator lint_off UNUSEDSIGNAL */
  half_cfg_t skip_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign skip_tag = pointer[STAGE_B];
  assign skip_cfg = line_cfg_table[skip_tag];

  always_comb begin
    skip_eligible = skip_result.syndrome.s1 == '0 && !skip_result.syndrome.parity
        && (skip_cfg.code != CODE_N256 || skip_result.syndrome.s3 == '0)
        && skip_result.lrp_rel[0] >= skip_cfg.skip_threshold;
    skip_now = skip_eligible && skip_cfg.skip_en;
  end

  for (genvar x = 1; x < NUM_STAGES; x++) begin : g_stage_start
    logic [TIME_W-1:0] elapsed;
    logic [TIME_W-1:0] target;
    window_t period;

    assign period = period_table[pointer[x]];
    assign elapsed = now - time_table[pointer[x]];
    assign target = TIME_W'(x) * TIME_W'(period) - 1'b1;
    assign due[x] = pointer[x] != next_tag && elapsed == target;
    assign start_next[x] = due[x]
        && ((x == STAGE_D) || !((x == STAGE_B) ? skip_now : skipped_table[pointer[x]]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pointer[x] <= '0;
        start_q[x] <= 1'b0;
        start_tag_q[x] <= '0;
      end else begin
        start_q[x] <= start_next[x];
        if (due[x]) begin
          pointer[x] <= pointer[x] + 1'b1;
          start_tag_q[x] <= pointer[x];
        end
      end
    end
  end

  // skip flags, settled when the line reaches stage B
  always_ff @(posedge clk) begin
    if (due[STAGE_B]) begin
      eligible_table[skip_tag] <= skip_eligible;
      skipped_table[skip_tag]  <= skip_now;
    end
  end

  assign start_b = start_q[1];
  assign start_c = start_q[2];
  assign start_d = start_q[3];

  line_info_t [NUM_STAGES-1:1] stage_info;

  always_comb begin
    for (int x = 1; x < NUM_STAGES; x++) begin
      stage_info[x].tag = start_tag_q[x];
      stage_info[x].cfg = line_cfg_table[start_tag_q[x]];
      stage_info[x].words = words_table[start_tag_q[x]];
      stage_info[x].period = period_table[start_tag_q[x]];
      stage_info[x].pos_base = pos_base_table[start_tag_q[x]];
      stage_info[x].candidate_base = candidate_base_table[start_tag_q[x]];
      stage_info[x].group_base = group_base_table[start_tag_q[x]];
      stage_info[x].skip_eligible = eligible_table[start_tag_q[x]];
      stage_info[x].skipped = skipped_table[start_tag_q[x]];
    end
  end

  assign info_b = stage_info[1];
  assign info_c = stage_info[2];
  assign info_d = stage_info[3];

  // stage windows
  window_t [NUM_STAGES-1:0] remaining;
  window_t [NUM_STAGES-1:0] remaining_next;
  logic [NUM_STAGES-1:0] window_start;
  logic [NUM_STAGES-1:0] window_start_next;
  window_t [NUM_STAGES-1:0] window_length;

  assign window_start = {start_q, line_start};
  assign window_start_next = {start_next, line_start_next};
  assign window_length = {
    stage_window(STAGE_D, info_d.words, info_d.cfg.p),
    stage_window(STAGE_C, info_c.words, info_c.cfg.p),
    stage_window(STAGE_B, info_b.words, info_b.cfg.p),
    stage_window(STAGE_A, start_words, line_cfg.p)
  };

  // Windows of lines in consecutive slots can overlap, and lines of two
  // codes with equal S can have windows of different lengths. Taking the
  // later end keeps the union exact whatever the lengths.
  for (genvar x = 0; x < NUM_STAGES; x++) begin : g_window
    window_t left;
    window_t opened;

    assign left = (remaining[x] != '0) ? remaining[x] - 1'b1 : '0;
    assign opened = window_length[x] - 1'b1;
    assign remaining_next[x] = (window_start[x] && opened > left) ? opened : left;

    // stage_enable drives a port, so it is registered from the starts and
    // counts of the next cycle. Stage A takes its start from the port, one
    // cycle ahead of the intake register.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        remaining[x]    <= '0;
        stage_enable[x] <= 1'b0;
      end else begin
        remaining[x]    <= remaining_next[x];
        stage_enable[x] <= window_start_next[x] || remaining_next[x] != '0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [TIME_W-1:0] since_start;
  window_t last_slot;
  logic started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= '0;
      last_slot <= '0;
      started <= 1'b0;
    end else if (line_start) begin
      since_start <= 1;
      last_slot <= start_period - window_t'(ENGINE_STAGE_TAIL);
      started <= 1'b1;
    end else if (since_start != '1) begin
      since_start <= since_start + 1'b1;
    end
  end

  a_line_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_start && started |-> since_start >= TIME_W'(last_slot))
  else $error("vx_engine: line start %0d cycles after the previous one", since_start);

  a_line_code_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_start |-> line_cfg.code != CODE_RESERVED && line_cfg.p >= P_W'(MIN_P)
      && line_cfg.p <= P_W'(MAX_LRP));

  for (genvar x = 0; x < NUM_STAGES; x++) begin : g_window_check
    a_enable_from_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_enable[x] == (window_start[x] || remaining[x] != '0))
    else $error("vx_engine: stage %0d enable differs from its window count", x);
  end

  a_lines_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_start |-> next_tag + 1'b1 != pointer[STAGE_D])
  else $error("vx_engine: line table full");
`endif

endmodule
