module vx_metric_competitors
  import vx_pkg::*;
  import vx_engine_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          start,
    // only the settings and results that the competitor stage needs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_info_t                                    info,
    input  intake_result_t                                intake,
    /* verilator lint_on UNUSEDSIGNAL */
    input  decision_t                                     decision,
    output logic                                          candidate_read,
    output logic           [        CANDIDATE_RING_W-1:0] candidate_addr,
    input  candidate_t                                    candidate_data,
    output logic           [                 GROUP_W-1:0] table_group,
    output logic           [      GROUP_POS_W-LANE_W-1:0] table_word,
    input  metric_t        [                   LANES-1:0] table_data,
    output logic                                          ring_write,
    output logic           [COMPETITOR_RING_W-LANE_W-1:0] ring_addr,
    output logic           [          LANES*METRIC_W-1:0] ring_data,
    input  logic           [              SCAN_TAG_W-1:0] output_tag,
    output scan_result_t                                  output_scan
);

  localparam int unsigned STEP_W = PATTERN_W;

  typedef struct packed {
    line_tag_t tag;
    logic [SCAN_SLOTS-1:0] valid;
    logic [SCAN_SLOTS-1:0] is_ext;
    logic [SCAN_SLOTS-1:0] changed;
    pos_t [SCAN_SLOTS-1:0] pos;
    logic [SCAN_SLOTS-1:0][MAX_LRP-1:0] lrp_match;
  } scan_line_t;

  // scan slots of a new line
  scan_line_t setup;
  pos_t ext_pos;

  assign ext_pos = ext_position(info.words);

  always_comb begin
    setup = '0;
    setup.tag = info.tag;
    for (int e = 0; e < MAX_LRP; e++) begin
      setup.pos[e]   = intake.lrp_pos[e];
      setup.valid[e] = e < int'(info.cfg.p);
    end
    setup.pos[SLOT_EXT]   = ext_pos;
    setup.valid[SLOT_EXT] = 1'b1;
    for (int c = 0; c < 2; c++) begin
      setup.pos[SLOT_CORRECTION+c]   = decision.candidate.corr_pos[c];
      setup.valid[SLOT_CORRECTION+c] = decision.found && decision.candidate.corr_valid[c];
    end

    for (int e = 0; e < SCAN_SLOTS; e++) begin
      logic corrected;
      setup.is_ext[e] = setup.pos[e] == ext_pos;
      for (int k = 0; k < MAX_LRP; k++) begin
        setup.lrp_match[e][k] = k < int'(info.cfg.p) && intake.lrp_pos[k] == setup.pos[e];
      end
      corrected = 1'b0;
      for (int c = 0; c < 2; c++) begin
        corrected = corrected || (decision.candidate.corr_valid[c] && decision.candidate.corr_pos[c] == setup.pos[e]);
      end
      setup.changed[e] = setup.is_ext[e] ? decision.candidate.ext_changed
          : ((decision.index & setup.lrp_match[e]) != '0) ^ corrected;
    end
  end

  // line registers, two because the scan of a line ends after the next line starts
  scan_line_t scan_line[2];
  logic line_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_parity <= 1'b0;
    end else if (start) begin
      line_parity <= !line_parity;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      scan_line[!line_parity] <= setup;
    end
  end

  // step counter for the candidate scan and the table transfer
  logic active;
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] scan_last;
  logic [STEP_W-1:0] transfer_last;
  logic [STEP_W-1:0] step_last;
  logic [CANDIDATE_RING_W-1:0] candidate_base;
  logic [GROUP_W-1:0] group_base;
  logic [COMPETITOR_RING_W-LANE_W-1:0] ring_base;

  assign step_last = scan_last > transfer_last ? scan_last : transfer_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      step   <= '0;
    end else if (start) begin
      active <= 1'b1;
      step   <= '0;
    end else if (active) begin
      active <= step != step_last;
      step   <= step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      scan_last <= STEP_W'((1 << info.cfg.p) - 1);
      transfer_last <= STEP_W'(info.words - 1'b1);
      candidate_base <= info.candidate_base;
      group_base <= info.group_base;
      ring_base <= info.pos_base[COMPETITOR_RING_W-1:LANE_W];
    end
  end

  // table transfer
  always_comb begin
    logic [GROUP_W:0] group;
    group = {1'b0, group_base} + (GROUP_W + 1)'(step[STEP_W-1:GROUP_POS_W-LANE_W]);
    if (group >= (GROUP_W + 1)'(NUM_GROUPS)) begin
      group = group - (GROUP_W + 1)'(NUM_GROUPS);
    end
    table_group = group[GROUP_W-1:0];
    table_word  = step[GROUP_POS_W-LANE_W-1:0];
    ring_write  = active && step <= transfer_last;
    ring_addr   = ring_base + (COMPETITOR_RING_W - LANE_W)'(step);
    ring_data   = table_data;
  end

  // candidate scan
  logic scan_valid;
  logic scan_first;
  logic scan_final;
  logic scan_parity;
  logic [PATTERN_W-1:0] scan_index;

  assign candidate_read = active && step <= scan_last;
  assign candidate_addr = candidate_base + CANDIDATE_RING_W'(step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
    end else begin
      scan_valid <= candidate_read;
    end
  end

  always_ff @(posedge clk) begin
    if (candidate_read) begin
      scan_first  <= step == '0;
      scan_final  <= step == scan_last;
      scan_parity <= line_parity;
      scan_index  <= PATTERN_W'(step);
    end
  end

  scan_line_t current;
  metric_t [SCAN_SLOTS-1:0] least;
  metric_t [SCAN_SLOTS-1:0] least_next;
  scan_result_t scan_table[1 << SCAN_TAG_W];

  assign current = scan_line[scan_parity];

  always_comb begin
    for (int e = 0; e < SCAN_SLOTS; e++) begin
      logic corrected;
      logic changed;
      corrected = 1'b0;
      for (int c = 0; c < 2; c++) begin
        corrected = corrected || (candidate_data.corr_valid[c] && candidate_data.corr_pos[c] == current.pos[e]);
      end
      changed = current.is_ext[e] ? candidate_data.ext_changed
          : ((scan_index & current.lrp_match[e]) != '0) ^ corrected;
      least_next[e] = scan_first ? NO_METRIC : least[e];
      if (candidate_data.ok && changed != current.changed[e] && candidate_data.metric < least_next[e]) begin
        least_next[e] = candidate_data.metric;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid) begin
      least <= least_next;
      if (scan_final) begin
        scan_table[current.tag[SCAN_TAG_W-1:0]] <= '{
            valid: current.valid,
            changed: current.changed,
            pos: current.pos,
            metric: least_next
        };
      end
    end
  end

  assign output_scan = scan_table[output_tag];

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active || step == step_last)
  else $error("vx_engine: competitor stage started before the previous line was read");

  a_decision_changes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) start && decision.found |-> $countones(
      setup.changed & setup.valid
  ) <= MAX_CHANGED);
`endif

endmodule
