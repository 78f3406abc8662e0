module vx_metric_candidates
  import vx_pkg::*;
  import vx_engine_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          start,
    // only the settings and results that the pattern stage needs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_info_t                                                    info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  intake_result_t                                                intake,
    output logic                                                          pattern_start,
    output code_e                                                         pattern_code,
    output logic            [             P_W-1:0]                        pattern_p,
    output short_t                                                        pattern_shortening,
    output syndrome_t                                                     pattern_base,
    output pos_t            [         MAX_LRP-1:0]                        pattern_lrp,
    input  logic                                                          result_valid,
    input  pattern_result_t                                               result,
    output logic            [                 1:0]                        lookup_enable,
    output logic            [                 1:0][REL_RING_W-LANE_W-1:0] lookup_addr,
    input  logic            [                 1:0][      LANES*REL_W-1:0] lookup_data,
    output logic                                                          candidate_write,
    output logic            [CANDIDATE_RING_W-1:0]                        candidate_addr,
    output candidate_t                                                    candidate_data,
    output logic                                                          clear_valid,
    output logic            [         GROUP_W-1:0]                        clear_group,
    output words_t                                                        clear_words,
    output logic            [                 1:0]                        update_valid,
    output logic            [                 1:0][     TABLE_ADDR_W-1:0] update_addr,
    output metric_t                                                       update_metric,
    input  logic            [  DECISION_TAG_W-1:0]                        competitor_tag,
    output decision_t                                                     competitor_decision,
    input  logic            [  DECISION_TAG_W-1:0]                        output_tag,
    output decision_t                                                     output_decision
);

  localparam int unsigned NUM_PENDING = 4;
  localparam int unsigned PENDING_W = 2;

  typedef struct packed {
    line_tag_t tag;
    pos_t ext_pos;
    pos_t [MAX_LRP-1:0] lrp_pos;
    rel_t [MAX_LRP-1:0] lrp_rel;
    rel_t ext_rel;
    logic [REL_RING_W-1:0] pos_base;
    logic [CANDIDATE_RING_W-1:0] candidate_base;
    logic [GROUP_W-1:0] group_base;
  } result_line_t;

  // pattern issue
  // The pattern decoder looks its syndrome contributions up in the parent
  // code's tables, so it takes the positions moved up by the shortening.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_start <= 1'b0;
    end else begin
      pattern_start <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pattern_code <= info.cfg.code;
      pattern_p <= info.cfg.p;
      pattern_shortening <= info.cfg.shortening;
      pattern_base <= intake.syndrome;
      for (int k = 0; k < MAX_LRP; k++) begin
        pattern_lrp[k] <= {
          intake.lrp_pos[k][POS_W-1:LANE_W] + BEAT_W'(info.cfg.shortening),
          intake.lrp_pos[k][LANE_W-1:0]
        };
      end
    end
  end

  assign clear_valid = start;
  assign clear_group = info.group_base;
  assign clear_words = info.words;

  // lines waiting for their results
  result_line_t pending[NUM_PENDING];
  logic [PENDING_W-1:0] push_ptr;
  logic [PENDING_W-1:0] pop_ptr;
  result_line_t line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ptr <= '0;
      pop_ptr  <= '0;
    end else begin
      if (start) begin
        push_ptr <= push_ptr + 1'b1;
      end
      if (result_valid && result.last) begin
        pop_ptr <= pop_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pending[push_ptr] <= '{
          tag: info.tag,
          ext_pos: ext_position(info.words),
          lrp_pos: intake.lrp_pos,
          lrp_rel: intake.lrp_rel,
          ext_rel: intake.ext_rel,
          pos_base: info.pos_base[REL_RING_W-1:0],
          candidate_base: info.candidate_base,
          group_base: info.group_base
      };
    end
  end

  assign line = pending[pop_ptr];

  // flips, cancellations and look-ups
  logic [1:0][MAX_LRP-1:0] cancel;
  logic [1:0] counted;
  logic [MAX_LRP-1:0] flip_counted;
  logic [METRIC_W-1:0] flip_sum;
  pos_t ext_pos;

  assign ext_pos = line.ext_pos;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < MAX_LRP; k++) begin
        cancel[c][k] = result.corr_valid[c] && result.index[k] && result.corr_pos[c] == line.lrp_pos[k];
      end
      counted[c] = result.corr_valid[c] && cancel[c] == '0;
    end

    flip_sum = result.ext_changed ? METRIC_W'(line.ext_rel) : '0;
    for (int k = 0; k < MAX_LRP; k++) begin
      flip_counted[k] = result.index[k] && line.lrp_pos[k] != ext_pos && !cancel[0][k] && !cancel[1][k];
      if (flip_counted[k]) begin
        flip_sum = flip_sum + METRIC_W'(line.lrp_rel[k]);
      end
    end

    for (int c = 0; c < 2; c++) begin
      lookup_enable[c] = result_valid && result.corr_valid[c];
      lookup_addr[c] = line.pos_base[REL_RING_W-1:LANE_W] + (REL_RING_W - LANE_W)'(result.corr_pos[c][POS_W-1:LANE_W]);
    end
  end

  logic lookup_valid;
  logic [PATTERN_W-1:0] lookup_index;
  logic lookup_last;
  candidate_t lookup_candidate;
  logic [1:0] lookup_counted;
  logic [METRIC_W-1:0] lookup_flip_sum;
  logic [DECISION_TAG_W-1:0] lookup_tag;
  logic [CANDIDATE_RING_W-1:0] lookup_candidate_addr;
  logic [GROUP_W-1:0] lookup_group_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      lookup_index <= result.index;
      lookup_last <= result.last;
      lookup_candidate <= '{
          ok: result.ok,
          metric: '0,
          corr_valid: result.corr_valid,
          corr_pos: result.corr_pos,
          ext_changed: result.ext_changed
      };
      lookup_counted <= counted;
      lookup_flip_sum <= flip_sum;
      lookup_tag <= line.tag[DECISION_TAG_W-1:0];
      lookup_candidate_addr <= line.candidate_base + CANDIDATE_RING_W'(result.index);
      lookup_group_base <= line.group_base;
    end
  end

  // candidate metric
  metric_t metric;

  always_comb begin
    metric = lookup_flip_sum;
    for (int c = 0; c < 2; c++) begin
      if (lookup_counted[c]) begin
        metric = metric + METRIC_W'(lookup_data[c][lookup_candidate.corr_pos[c][LANE_W-1:0]*REL_W+:REL_W]);
      end
    end
  end

  logic scored_valid;
  logic [PATTERN_W-1:0] scored_index;
  logic scored_last;
  candidate_t scored;
  logic [DECISION_TAG_W-1:0] scored_tag;
  logic [CANDIDATE_RING_W-1:0] scored_candidate_addr;
  logic [GROUP_W-1:0] scored_group_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scored_valid <= 1'b0;
    end else begin
      scored_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      scored_index <= lookup_index;
      scored_last <= lookup_last;
      scored <= lookup_candidate;
      scored.metric <= metric;
      scored_tag <= lookup_tag;
      scored_candidate_addr <= lookup_candidate_addr;
      scored_group_base <= lookup_group_base;
    end
  end

  // candidate store and minimum table
  assign candidate_write = scored_valid;
  assign candidate_addr  = scored_candidate_addr;
  assign candidate_data  = scored;
  assign update_metric   = scored.metric;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [GROUP_W:0] group;
      group = {1'b0, scored_group_base} + (GROUP_W + 1)'(scored.corr_pos[c][POS_W-1:GROUP_POS_W]);
      if (group >= (GROUP_W + 1)'(NUM_GROUPS)) begin
        group = group - (GROUP_W + 1)'(NUM_GROUPS);
      end
      update_valid[c] = scored_valid && scored.ok && scored.corr_valid[c];
      update_addr[c]  = {group[GROUP_W-1:0], scored.corr_pos[c][GROUP_POS_W-1:0]};
    end
  end

  // best candidate, the lowest index among equal metrics
  decision_t best;
  decision_t best_next;
  decision_t decision_table[1 << DECISION_TAG_W];

  always_comb begin
    best_next = best;
    if (scored_index == '0) begin
      best_next.found = 1'b0;
    end
    if (scored.ok && (!best_next.found || scored.metric < best_next.candidate.metric)) begin
      best_next.found = 1'b1;
      best_next.index = scored_index;
      best_next.candidate = scored;
    end
  end

  always_ff @(posedge clk) begin
    if (scored_valid) begin
      best <= best_next;
      if (scored_last) begin
        decision_table[scored_tag] <= best_next;
      end
    end
  end

  assign competitor_decision = decision_table[competitor_tag];
  assign output_decision = decision_table[output_tag];

`ifndef SYNTHESIS
  logic next_result_owed;
  logic [PATTERN_W-1:0] previous_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_result_owed <= 1'b0;
    end else begin
      next_result_owed <= result_valid && !result.last;
    end
  end

  always_ff @(posedge clk) begin
    previous_index <= result.index;
  end

  a_results_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_result_owed |-> result_valid && result.index == previous_index + 1'b1)
  else $error("vx_engine: pattern results out of order");

  a_results_for_a_line :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> push_ptr != pop_ptr)
  else $error("vx_engine: pattern result without a line");

  a_pending_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> push_ptr + 1'b1 != pop_ptr);

  a_metric_limit :
  assert property (@(posedge clk) disable iff (!rst_n) scored_valid && scored.ok |-> scored.metric <= METRIC_W'(METRIC_LIMIT))
  else $error("vx_engine: candidate metric %0d above %0d", scored.metric, METRIC_LIMIT);

  a_corrections_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result.corr_valid == 2'b11 |-> result.corr_pos[0] != result.corr_pos[1]);

  a_corrections_below_ext :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result.corr_valid[0] |-> result.corr_pos[0] < ext_pos
      && (!result.corr_valid[1] || result.corr_pos[1] < ext_pos));
`endif

endmodule
