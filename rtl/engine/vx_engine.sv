module vx_engine
  import vx_pkg::*;
  import vx_engine_pkg::*;
#(
    parameter vx_cfg_t CFG = VX_CFG
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               line_start,
    input  half_cfg_t          line_cfg,
    input  logic               in_valid,
    input  engine_in_t         in_beat,
    output logic               out_valid,
    output engine_out_t        out_beat,
    output logic               report_valid,
    output line_report_t       report,
    output logic         [3:0] stage_enable
);

  if (CFG.max_n != MAX_N) begin : g_size_check
    $error("vx_engine: line buffers are sized for lines of %0d positions", MAX_N);
  end

  // intake register
  logic line_start_q;
  half_cfg_t line_cfg_q;
  logic in_valid_q;
  engine_in_t in_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_start_q <= 1'b0;
      line_cfg_q   <= '0;
      in_valid_q   <= 1'b0;
    end else begin
      line_start_q <= line_start;
      line_cfg_q   <= line_cfg;
      in_valid_q   <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_beat_q <= in_beat;
  end

  // line control and stage windows
  line_info_t info_a;
  line_info_t info_b;
  line_info_t info_c;
  line_info_t info_d;
  logic start_b;
  logic start_c;
  logic start_d;
  line_tag_t skip_tag;
  intake_result_t skip_result;

  vx_engine_control u_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .line_start_next(line_start),
      .line_start     (line_start_q),
      .line_cfg       (line_cfg_q),
      .info_a         (info_a),
      .skip_tag       (skip_tag),
      .skip_result    (skip_result),
      .start_b        (start_b),
      .info_b         (info_b),
      .start_c        (start_c),
      .info_c         (info_c),
      .start_d        (start_d),
      .info_d         (info_d),
      .stage_enable   (stage_enable)
  );

  // stage clocks
  // Keep every stage clock running while rst_n is low, so that the assertions
  // on a gated clock sample the reset and drop attempts that it cut short.
  // Some simulators check disable iff only on a clock edge. The flops need no
  // clock to reset, and rst_n leaves the synchronizer on clk, so the enable
  // path is an ordinary one-cycle path. The pattern decoder takes the beats
  // on the stage A clock and solves the patterns on the stage B clock. A
  // stage clock stops only after the last edge that its lines need, and
  // results handed to a later stage stay in flops or RAM words while it is
  // stopped.
  logic [3:0] gate_enable;
  logic clk_a;
  logic clk_b;
  logic clk_c;
  logic clk_d;

  assign gate_enable = stage_enable | {4{!rst_n}};

  vx_clock_gate u_gate_a (
      .clk        (clk),
      .enable     (gate_enable[STAGE_A]),
      .test_enable(1'b0),
      .gated_clk  (clk_a)
  );

  vx_clock_gate u_gate_b (
      .clk        (clk),
      .enable     (gate_enable[STAGE_B]),
      .test_enable(1'b0),
      .gated_clk  (clk_b)
  );

  vx_clock_gate u_gate_c (
      .clk        (clk),
      .enable     (gate_enable[STAGE_C]),
      .test_enable(1'b0),
      .gated_clk  (clk_c)
  );

  vx_clock_gate u_gate_d (
      .clk        (clk),
      .enable     (gate_enable[STAGE_D]),
      .test_enable(1'b0),
      .gated_clk  (clk_d)
  );

  // stage A: intake
  logic feed_valid;
  logic feed_first;
  logic feed_last;
  logic [BEAT_W-1:0] feed_beat;
  code_e feed_code;
  rel_t [LANES-1:0] feed_rel;
  logic [LANES-1:0] feed_hard;
  logic soft_write;
  logic [SOFT_RING_W-LANE_W-1:0] soft_write_addr;
  logic [LANES*(LLR_W+1)-1:0] soft_write_data;
  logic rel_write;
  logic [REL_RING_W-LANE_W-1:0] rel_write_addr;
  logic [LANES*REL_W-1:0] rel_write_data;
  logic sorter_valid;
  pos_t [MAX_LRP-1:0] sorter_pos;
  rel_t [MAX_LRP-1:0] sorter_rel;
  logic base_valid;
  syndrome_t base_syndrome;
  intake_result_t intake_b;
  intake_result_t intake_c;

  vx_engine_intake u_intake (
      .clk          (clk_a),
      .rst_n        (rst_n),
      .line_start   (line_start_q),
      .info         (info_a),
      .in_valid     (in_valid_q),
      .in_beat      (in_beat_q),
      .feed_valid   (feed_valid),
      .feed_first   (feed_first),
      .feed_last    (feed_last),
      .feed_beat    (feed_beat),
      .feed_code    (feed_code),
      .feed_rel     (feed_rel),
      .feed_hard    (feed_hard),
      .soft_write   (soft_write),
      .soft_addr    (soft_write_addr),
      .soft_data    (soft_write_data),
      .rel_write    (rel_write),
      .rel_addr     (rel_write_addr),
      .rel_data     (rel_write_data),
      .sorter_valid (sorter_valid),
      .sorter_pos   (sorter_pos),
      .sorter_rel   (sorter_rel),
      .base_valid   (base_valid),
      .base_syndrome(base_syndrome),
      .skip_tag     (skip_tag),
      .skip_result  (skip_result),
      .issue_tag    (info_b.tag),
      .issue_result (intake_b),
      .scan_tag     (info_c.tag),
      .scan_result  (intake_c)
  );

  vx_reliability_sorter u_sorter (
      .clk      (clk_a),
      .rst_n    (rst_n),
      .in_valid (feed_valid),
      .in_first (feed_first),
      .in_last  (feed_last),
      .in_beat  (feed_beat),
      .in_rel   (feed_rel),
      .out_valid(sorter_valid),
      .out_pos  (sorter_pos),
      .out_rel  (sorter_rel)
  );

  logic pattern_start;
  code_e pattern_code;
  logic [P_W-1:0] pattern_p;
  short_t pattern_shortening;
  syndrome_t pattern_base;
  pos_t [MAX_LRP-1:0] pattern_lrp;
  logic result_valid;
  pattern_result_t result;

  vx_tp_decoder u_tp_decoder (
      .clk_a             (clk_a),
      .clk_b             (clk_b),
      .rst_n             (rst_n),
      .in_valid          (feed_valid),
      .in_first          (feed_first),
      .in_last           (feed_last),
      .in_beat           (feed_beat),
      .in_code           (feed_code),
      .in_hard           (feed_hard),
      .base_valid        (base_valid),
      .base_syndrome     (base_syndrome),
      .pattern_start     (pattern_start),
      .pattern_code      (pattern_code),
      .pattern_p         (pattern_p),
      .pattern_shortening(pattern_shortening),
      .pattern_base      (pattern_base),
      .pattern_lrp       (pattern_lrp),
      .result_valid      (result_valid),
      .result            (result)
  );

  // line buffers
  // The reliabilities are read at two correction positions per cycle, so
  // they are kept twice.
  logic [1:0] lookup_enable;
  logic [1:0][REL_RING_W-LANE_W-1:0] lookup_addr;
  logic [1:0][LANES*REL_W-1:0] lookup_data;
  logic soft_read;
  logic [SOFT_RING_W-LANE_W-1:0] soft_read_addr;
  logic [LANES*(LLR_W+1)-1:0] soft_read_data;

  for (genvar c = 0; c < 2; c++) begin : g_rel_buffer
    vx_regfile_1r1w #(
        .DEPTH(REL_WORDS),
        .WIDTH(LANES * REL_W)
    ) u_rel_buffer (
        .clk         (clk),
        .write_enable(rel_write),
        .write_addr  (rel_write_addr),
        .write_data  (rel_write_data),
        .read_enable (lookup_enable[c]),
        .read_addr   (lookup_addr[c]),
        .read_data   (lookup_data[c])
    );
  end

  vx_regfile_1r1w #(
      .DEPTH(SOFT_WORDS),
      .WIDTH(LANES * (LLR_W + 1))
  ) u_soft_buffer (
      .clk         (clk),
      .write_enable(soft_write),
      .write_addr  (soft_write_addr),
      .write_data  (soft_write_data),
      .read_enable (soft_read),
      .read_addr   (soft_read_addr),
      .read_data   (soft_read_data)
  );

  // stages B, C and D
  vx_metric_unit u_metric (
      .clk               (clk),
      .clk_b             (clk_b),
      .clk_c             (clk_c),
      .clk_d             (clk_d),
      .rst_n             (rst_n),
      .start_b           (start_b),
      .info_b            (info_b),
      .intake_b          (intake_b),
      .start_c           (start_c),
      .info_c            (info_c),
      .intake_c          (intake_c),
      .start_d           (start_d),
      .info_d            (info_d),
      .pattern_start     (pattern_start),
      .pattern_code      (pattern_code),
      .pattern_p         (pattern_p),
      .pattern_shortening(pattern_shortening),
      .pattern_base      (pattern_base),
      .pattern_lrp       (pattern_lrp),
      .result_valid      (result_valid),
      .result            (result),
      .lookup_enable     (lookup_enable),
      .lookup_addr       (lookup_addr),
      .lookup_data       (lookup_data),
      .soft_read         (soft_read),
      .soft_addr         (soft_read_addr),
      .soft_data         (soft_read_data),
      .out_valid         (out_valid),
      .out_beat          (out_beat),
      .report_valid      (report_valid),
      .report            (report)
  );

`ifndef SYNTHESIS
  localparam int unsigned MIN_WORDS = line_words(CODE_N64, short_t'(short_max(CODE_N64)));
  localparam int unsigned MAX_WORDS = MAX_N / LANES;

  words_t port_words;

  assign port_words = line_word_count(line_cfg.code, line_cfg.shortening);

  // output timing of every line length and p
  // A line start marks every cycle in which the line owes a beat or its
  // report, in a ring indexed by the cycle count. The marks of overlapping
  // lines are combined, and the reset clears those still pending, as disable
  // iff ends the threads of a property.
  localparam int unsigned MAX_SLOT = (MAX_WORDS > (1 << MAX_LRP)) ? MAX_WORDS : (1 << MAX_LRP);
  localparam int unsigned MAX_LATENCY = engine_latency(MAX_SLOT);
  localparam int unsigned LATENCY_W = $clog2(MAX_LATENCY + 1);
  localparam int unsigned RING_W = $clog2(MAX_LATENCY + MAX_WORDS + 1);

  typedef logic [RING_W-1:0] ring_t;

  logic line_timed;
  int unsigned line_slot;
  logic [LATENCY_W-1:0] line_latency;
  ring_t now;
  ring_t first_beat;
  logic [(1<<RING_W)-1:0] beat_owed;
  logic [(1<<RING_W)-1:0] report_owed;
  logic [LATENCY_W-1:0] latency_owed[1<<RING_W];

  assign line_timed = line_start && port_words >= words_t'(MIN_WORDS) && port_words <= words_t'(MAX_WORDS)
      && line_cfg.p >= P_W'(MIN_P) && line_cfg.p <= P_W'(MAX_LRP);
  assign line_slot = (int'(port_words) > (1 << line_cfg.p)) ? int'(port_words) : (1 << line_cfg.p);
  assign line_latency = LATENCY_W'(engine_latency(line_slot));
  assign first_beat = now + ring_t'(line_latency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now         <= '0;
      beat_owed   <= '0;
      report_owed <= '0;
    end else begin
      now <= now + 1'b1;
      beat_owed[now] <= 1'b0;
      report_owed[now] <= 1'b0;
      if (line_timed) begin
        for (int unsigned k = 0; k < int'(port_words); k++) begin
          beat_owed[first_beat+ring_t'(k)] <= 1'b1;
        end
        report_owed[first_beat+ring_t'(port_words)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_timed) begin
      for (int unsigned k = 0; k <= int'(port_words); k++) begin
        latency_owed[first_beat+ring_t'(k)] <= line_latency;
      end
    end
  end

  a_output_timing :
  assert property (@(posedge clk) disable iff (!rst_n) beat_owed[now] |-> out_valid)
  else $error("vx_engine: output of a line off its latency of %0d cycles", $sampled(latency_owed[now]));

  a_report_timing :
  assert property (@(posedge clk) disable iff (!rst_n) report_owed[now] |-> report_valid)
  else $error("vx_engine: report of a line off its latency of %0d cycles", $sampled(latency_owed[now]));

  // nothing leaves that was not started
  logic [ COUNT_W+3:0] beats_due;
  logic [LINE_TAG_W:0] reports_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_due   <= '0;
      reports_due <= '0;
    end else begin
      beats_due <= beats_due + (line_start ? (COUNT_W + 4)'(port_words) : '0)
          - (COUNT_W + 4)'(out_valid);
      reports_due <= reports_due + (LINE_TAG_W + 1)'(line_start_q) - (LINE_TAG_W + 1)'(report_valid);
    end
  end

  a_output_expected :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> beats_due != '0)
  else $error("vx_engine: output beat of no line");

  // a line of another slot length starts inside the engine only after the
  // report of the line before, which allows its port start in the report cycle
  logic [SLOT_W:0] last_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_slot <= '0;
    end else if (line_start_q) begin
      last_slot <= (SLOT_W + 1)'(slot_cycles(line_cfg_q.code, line_cfg_q.shortening, line_cfg_q.p));
    end
  end

  a_slot_change_after_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_start_q && last_slot != '0 && last_slot != (SLOT_W + 1)'(slot_cycles(
      line_cfg_q.code, line_cfg_q.shortening, line_cfg_q.p
  )) |-> reports_due == '0)
  else $error("vx_engine: line of another slot length before the previous report");

  a_report_expected :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> reports_due != '0)
  else $error("vx_engine: report of no line");

  a_report_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> report.diff_count <= COUNT_W'(MAX_N));

  // sorter and pattern decoder latencies
  logic [SORTER_LATENCY-1:0] sorter_owed;
  logic [BASE_LATENCY-1:0] base_owed;
  logic [SOLVER_LATENCY-1:0] solver_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sorter_owed <= '0;
      base_owed   <= '0;
      solver_owed <= '0;
    end else begin
      sorter_owed <= {sorter_owed[SORTER_LATENCY-2:0], feed_valid && feed_last};
      base_owed   <= {base_owed[BASE_LATENCY-2:0], feed_valid && feed_last};
      solver_owed <= {solver_owed[SOLVER_LATENCY-2:0], pattern_start};
    end
  end

  a_sorter_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sorter_owed[SORTER_LATENCY-1] |-> sorter_valid)
  else $error("vx_engine: sorter latency differs from %0d", SORTER_LATENCY);

  a_base_latency :
  assert property (@(posedge clk) disable iff (!rst_n) base_owed[BASE_LATENCY-1] |-> base_valid)
  else $error("vx_engine: base syndrome latency differs from %0d", BASE_LATENCY);

  a_solver_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_owed[SOLVER_LATENCY-1] |-> result_valid && result.index == '0)
  else $error("vx_engine: solver latency differs from %0d", SOLVER_LATENCY);

  // line framing at the intake, on the free-running clock because stage A is
  // gated off outside a line
  logic [BEAT_W:0] intake_beats_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_beats_left <= '0;
    end else if (line_start) begin
      intake_beats_left <= port_words - 1'b1;
    end else if (intake_beats_left != '0) begin
      intake_beats_left <= intake_beats_left - 1'b1;
    end
  end

  a_line_start_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) line_start |-> in_valid)
  else $error("vx_engine: line start without an input beat");

  a_beats_inside_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> line_start == (intake_beats_left == '0))
  else $error("vx_engine: input beat outside a line or line start inside one");

  a_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) intake_beats_left != '0 |-> in_valid)
  else $error("vx_engine: gap in the input beats of a line");

  a_no_reserved_code :
  assert property (@(posedge clk) disable iff (!rst_n) line_start |-> line_cfg.code != CODE_RESERVED);

  a_shortening_of_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_start |-> int'(line_cfg.shortening) <= short_max(
      line_cfg.code
  ))
  else $error("vx_engine: shortening %0d beyond the code of the line", line_cfg.shortening);

  // stage windows
  // The windows still open at a cycle all end at or before the one that
  // reaches furthest, so a count of the cycles left in that window stands for
  // every one of them.
  localparam int unsigned LENGTHS = 1 << WINDOW_W;

  function automatic logic [LENGTHS-1:0] window_possible(int unsigned stage);
    logic [LENGTHS-1:0] possible;
    possible = '0;
    for (int unsigned w = MIN_WORDS; w <= MAX_WORDS; w++) begin
      for (int unsigned p = MIN_P; p <= MAX_LRP; p++) begin
        possible[stage_window(stage, words_t'(w), P_W'(p))] = 1'b1;
      end
    end
    possible[0] = 1'b0;
    return possible;
  endfunction

  logic [NUM_STAGES-1:0] window_start;
  window_t [NUM_STAGES-1:0] window_length;

  assign window_start = {start_d, start_c, start_b, line_start_q};
  assign window_length = {
    stage_window(STAGE_D, info_d.words, info_d.cfg.p),
    stage_window(STAGE_C, info_c.words, info_c.cfg.p),
    stage_window(STAGE_B, info_b.words, info_b.cfg.p),
    stage_window(STAGE_A, info_a.words, line_cfg_q.p)
  };

  for (genvar x = 0; x < NUM_STAGES; x++) begin : g_stage_window
    localparam logic [LENGTHS-1:0] POSSIBLE = window_possible(x);

    logic in_window;
    logic window_checked;
    window_t open_left;
    window_t checked_left;
    window_t checked_length;
    window_t due_length;

    assign in_window = window_start[x] || open_left != '0;
    assign window_checked = window_start[x] && POSSIBLE[window_length[x]];
    assign due_length = (checked_left != '0) ? checked_length : window_length[x];

    // cycles left after this one, in every window and in those of a possible length
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_left      <= '0;
        checked_left   <= '0;
        checked_length <= '0;
      end else begin
        if (window_start[x] && window_length[x] > open_left) begin
          open_left <= window_length[x] - 1'b1;
        end else if (open_left != '0) begin
          open_left <= open_left - 1'b1;
        end
        if (window_checked && window_length[x] > checked_left) begin
          checked_left   <= window_length[x] - 1'b1;
          checked_length <= window_length[x];
        end else if (checked_left != '0) begin
          checked_left <= checked_left - 1'b1;
        end
      end
    end

    a_enable_inside_window :
    assert property (@(posedge clk) disable iff (!rst_n) stage_enable[x] |-> in_window)
    else $error("vx_engine: stage %0d enabled outside the window of every line", x);

    a_window_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) in_window |-> gate_enable[x])
    else $error("vx_engine: stage %0d clock stopped inside the window of a line", x);

    a_whole_window :
    assert property (@(posedge clk) disable iff (!rst_n) window_checked || checked_left != '0 |-> gate_enable[x])
    else
      $error("vx_engine: stage %0d clock stopped inside a window of %0d cycles", x, $sampled(due_length));
  end

  // nothing is left in flight when a stage clock stops
  a_intake_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gate_enable[STAGE_A] |-> !u_intake.raw_valid && !feed_valid && !soft_write && !rel_write
      && !u_sorter.in_valid_q && !u_sorter.presort_valid && !sorter_valid)
  else $error("vx_engine: intake work with the stage A clock stopped");

  a_base_syndrome_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gate_enable[STAGE_A] |-> !u_tp_decoder.intake_valid && !base_valid)
  else $error("vx_engine: base syndrome work with the stage A clock stopped");

  a_solver_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gate_enable[STAGE_B] |-> !u_tp_decoder.start_valid && !u_tp_decoder.issue_active
      && !u_tp_decoder.solve_valid && !u_tp_decoder.u_solver.cube_valid
      && !u_tp_decoder.u_solver.ratio_valid && !u_tp_decoder.u_solver.locate_valid
      && !result_valid)
  else $error("vx_engine: solver work with the stage B clock stopped");

  a_patterns_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gate_enable[STAGE_B] |-> !pattern_start && lookup_enable == '0 && !u_metric.candidate_write
      && u_metric.u_table.write_valid == '0)
  else $error("vx_engine: pattern work with the stage B clock stopped");

  a_competitors_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gate_enable[STAGE_C] |-> !u_metric.candidate_read && !u_metric.ring_write
      && !u_metric.u_competitors.scan_valid)
  else $error("vx_engine: competitor work with the stage C clock stopped");

  a_output_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gate_enable[STAGE_D] |-> !soft_read && !out_valid && !report_valid)
  else $error("vx_engine: output work with the stage D clock stopped");
`endif

endmodule
