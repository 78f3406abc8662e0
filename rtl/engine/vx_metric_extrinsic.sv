module vx_metric_extrinsic
  import vx_pkg::*;
  import vx_engine_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start,
    // only the settings and results that the output needs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_info_t                                  info,
    input  decision_t                                   decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scan_result_t                                scan,
    output logic                                        soft_read,
    output logic         [      SOFT_RING_W-LANE_W-1:0] soft_addr,
    input  logic         [         LANES*(LLR_W+1)-1:0] soft_data,
    output logic                                        ring_read,
    output logic         [COMPETITOR_RING_W-LANE_W-1:0] ring_addr,
    input  logic         [          LANES*METRIC_W-1:0] ring_data,
    output logic                                        out_valid,
    output engine_out_t                                 out_beat,
    output logic                                        report_valid,
    output line_report_t                                report
);

  localparam int unsigned V_W = METRIC_W + 2;
  localparam int unsigned PRODUCT_W = V_W + SCALE_W;
  localparam int unsigned ROUNDING = 8;
  localparam int unsigned SCALE_SHIFT = 4;
  localparam int unsigned ROUNDED_W = PRODUCT_W - SCALE_SHIFT;

  typedef struct packed {
    logic [SCALE_W-1:0] alpha;
    logic [SCALE_W-1:0] beta;
    logic use_candidates;
    metric_t decision_metric;
    scan_result_t scan;
    logic skip_eligible;
    logic skipped;
  } output_line_t;

  // line registers, two because the output of a line ends after the next line starts
  output_line_t output_line[2];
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
      output_line[!line_parity] <= '{
          alpha: info.cfg.alpha,
          beta: info.cfg.beta,
          use_candidates: !info.skipped && decision.found,
          decision_metric: decision.candidate.metric,
          scan: scan,
          skip_eligible: info.skip_eligible,
          skipped: info.skipped
      };
    end
  end

  // buffer reads
  // Beat 0 is read in the start cycle, straight from the line settings, to
  // leave room for the extra rounding stage without moving the output.
  logic active;
  logic issue;
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] beat_last;
  logic [SOFT_RING_W-LANE_W-1:0] soft_base;
  logic [COMPETITOR_RING_W-LANE_W-1:0] ring_base;

  assign issue = start || active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      beat   <= '0;
    end else if (start) begin
      active <= 1'b1;
      beat   <= BEAT_W'(1);
    end else if (active) begin
      active <= beat != beat_last;
      beat   <= beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      beat_last <= BEAT_W'(info.words - 1'b1);
      soft_base <= info.pos_base[SOFT_RING_W-1:LANE_W];
      ring_base <= info.pos_base[COMPETITOR_RING_W-1:LANE_W];
    end
  end

  assign soft_read = issue;
  assign soft_addr = start ? info.pos_base[SOFT_RING_W-1:LANE_W]
      : soft_base + (SOFT_RING_W - LANE_W)'(beat);
  assign ring_read = issue;
  assign ring_addr = start ? info.pos_base[COMPETITOR_RING_W-1:LANE_W]
      : ring_base + (COMPETITOR_RING_W - LANE_W)'(beat);

  logic read_valid;
  logic read_first;
  logic read_last;
  logic read_parity;
  logic [LANES-1:0][SCAN_SLOTS-1:0] read_match;

  // scan slot of every lane, the first one on a repeated position
  logic [BEAT_W-1:0] issue_beat;
  logic issue_parity;
  logic [SCAN_SLOTS-1:0] issue_valid;
  pos_t [SCAN_SLOTS-1:0] issue_pos;
  logic [LANES-1:0][SCAN_SLOTS-1:0] match;

  assign issue_beat = start ? '0 : beat;
  assign issue_parity = start ? !line_parity : line_parity;
  assign issue_valid = start ? scan.valid : output_line[line_parity].scan.valid;
  assign issue_pos = start ? scan.pos : output_line[line_parity].scan.pos;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic matched;
      matched  = 1'b0;
      match[l] = '0;
      for (int e = 0; e < SCAN_SLOTS; e++) begin
        if (!matched && issue_valid[e] && issue_pos[e] == {issue_beat, LANE_W'(l)}) begin
          matched = 1'b1;
          match[l][e] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_first  <= start;
      read_last   <= !start && beat == beat_last;
      read_parity <= issue_parity;
      read_match  <= match;
    end
  end

  // decision and scaled difference
  output_line_t line;
  llr_t [LANES-1:0] soft_value;
  logic [LANES-1:0] channel_hard;
  metric_t [LANES-1:0] table_metric;
  logic [LANES-1:0] decision_bit;
  logic [LANES-1:0] use_beta;
  logic [LANES-1:0][V_W-1:0] difference;
  // read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  metric_t [LANES-1:0] lane_competitor;
  /* verilator lint_on UNUSEDSIGNAL */

  assign line = output_line[read_parity];
  assign {channel_hard, soft_value} = soft_data;
  assign table_metric = ring_data;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      metric_t competitor;
      logic changed;
      logic signed [V_W-1:0] gap;
      competitor = read_match[l] == '0 ? table_metric[l] : '0;
      for (int e = 0; e < SCAN_SLOTS; e++) begin
        if (read_match[l][e]) begin
          competitor = competitor | line.scan.metric[e];
        end
      end
      changed = (read_match[l] & line.scan.changed) != '0;

      decision_bit[l] = soft_value[l][LLR_W-1] ^ (line.use_candidates && changed);
      use_beta[l] = !line.use_candidates || competitor == NO_METRIC;
      gap = V_W'(competitor) - V_W'(line.decision_metric);
      difference[l] = (decision_bit[l] ? -gap : gap) - V_W'(signed'(soft_value[l]));
      lane_competitor[l] = competitor;
    end
  end

  logic scale_valid;
  logic scale_first;
  logic scale_last;
  logic [SCALE_W-1:0] scale_alpha;
  logic [SCALE_W-1:0] scale_beta;
  logic [LANES-1:0] scale_decision;
  logic [LANES-1:0] scale_use_beta;
  logic [LANES-1:0] scale_differs;
  logic [LANES-1:0][V_W-1:0] scale_difference;
  line_report_t scale_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else begin
      scale_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      scale_first <= read_first;
      scale_last <= read_last;
      scale_alpha <= line.alpha;
      scale_beta <= line.beta;
      scale_decision <= decision_bit;
      scale_use_beta <= use_beta;
      scale_differs <= decision_bit ^ channel_hard;
      scale_difference <= difference;
      scale_report <= '{
          codeword: line.use_candidates || line.skipped,
          skip_eligible: line.skip_eligible,
          skipped: line.skipped,
          diff_count: '0
      };
    end
  end

  // scaled and rounded difference
  logic round_valid;
  logic round_first;
  logic round_last;
  logic [SCALE_W-1:0] round_beta;
  logic [LANES-1:0] round_decision;
  logic [LANES-1:0] round_use_beta;
  logic [LANES-1:0] round_differs;
  logic [LANES-1:0][ROUNDED_W-1:0] round_value;
  line_report_t round_report;
  logic [LANES-1:0][ROUNDED_W-1:0] rounded;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [PRODUCT_W-1:0] product;
      product = signed'({1'b0, scale_alpha}) * PRODUCT_W'(signed'(scale_difference[l]));
      rounded[l] = ROUNDED_W'((product + signed'(PRODUCT_W'(ROUNDING))) >>> SCALE_SHIFT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_valid <= 1'b0;
    end else begin
      round_valid <= scale_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      round_first <= scale_first;
      round_last <= scale_last;
      round_beta <= scale_beta;
      round_decision <= scale_decision;
      round_use_beta <= scale_use_beta;
      round_differs <= scale_differs;
      round_value <= rounded;
      round_report <= scale_report;
    end
  end

  // extrinsic
  llr_t [  LANES-1:0] extrinsic;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] count_next;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [ROUNDED_W-1:0] value;
      logic signed [LLR_W:0] fallback;
      llr_t saturated;
      value = round_value[l];
      if (value > ROUNDED_W'(LLR_MAX)) begin
        saturated = llr_t'(LLR_MAX);
      end else if (value < -ROUNDED_W'(LLR_MAX)) begin
        saturated = llr_t'(-LLR_MAX);
      end else begin
        saturated = llr_t'(value);
      end
      fallback = signed'({2'b0, round_beta, 1'b0});
      if (round_use_beta[l]) begin
        extrinsic[l] = llr_t'(round_decision[l] ? -fallback : fallback);
      end else begin
        extrinsic[l] = saturated;
      end
    end
    count_next = (round_first ? '0 : count) + COUNT_W'($countones(round_differs));
  end

  logic out_last;
  line_report_t out_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      report_valid <= 1'b0;
    end else begin
      out_valid <= round_valid;
      report_valid <= out_valid && out_last;
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid) begin
      count <= count_next;
      out_last <= round_last;
      out_beat.decision <= round_decision;
      out_beat.ext <= extrinsic;
      out_report <= round_report;
      out_report.diff_count <= count_next;
    end
    if (out_valid && out_last) begin
      report <= out_report;
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active)
  else $error("vx_engine: output stage started before the previous line was read");

  a_decision_metric_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && decision.found && !info.skipped |-> decision.candidate.metric <= METRIC_W'(METRIC_LIMIT));

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    a_competitor_not_below_decision :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid && !use_beta[l] |-> lane_competitor[l] >= line.decision_metric)
    else $error("vx_engine: competitor metric below the decision metric");
  end
`endif

endmodule
