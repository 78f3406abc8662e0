module tb_engine;

  localparam int unsigned MAX_WORDS = 65536;
  localparam int unsigned MAX_LINES = 2048;
  localparam int unsigned WORD_W = 104;
  localparam int unsigned PAYLOAD_W = 96;
  localparam int unsigned DELTA_W = 16;
  localparam int unsigned COUNT_W = 24;
  localparam int unsigned NUM_STAGES = 4;
  localparam int unsigned STAGE_D = 3;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WARMUP_CYCLES = 6;
  localparam int unsigned DRAIN_CYCLES = 24;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MAX_REPORTED = 32;
  localparam int unsigned HALF_PERIOD = 5;

  // engine timing from line_start at the port
  localparam int unsigned BEAT_LANES = 8;
  localparam int unsigned SHORT_UNIT = 8;
  localparam int unsigned STAGE_TAIL = 16;
  localparam int unsigned STAGE_DELAY = 1;
  localparam int unsigned OUTPUT_DELAY = 5;

  localparam logic [7:0] KIND_LINE = 8'h01;
  localparam logic [7:0] KIND_IN = 8'h02;
  localparam logic [7:0] KIND_OUT = 8'h03;
  localparam logic [7:0] KIND_REPORT = 8'h04;
  localparam logic [7:0] KIND_RESET = 8'h05;
  localparam logic [7:0] KIND_ENABLE = 8'h0e;
  localparam logic [7:0] KIND_END = 8'hff;

  localparam int unsigned IN_W = $bits(vx_pkg::engine_in_t);
  localparam int unsigned OUT_W = $bits(vx_pkg::engine_out_t);
  localparam int unsigned CFG_W = $bits(vx_pkg::half_cfg_t);
  localparam int unsigned REPORT_W = $bits(vx_pkg::line_report_t);

  logic clk;
  logic rst_n;
  logic line_start;
  vx_pkg::half_cfg_t line_cfg;
  logic in_valid;
  vx_pkg::engine_in_t in_beat;
  logic out_valid;
  vx_pkg::engine_out_t out_beat;
  logic report_valid;
  vx_pkg::line_report_t report;
  logic [NUM_STAGES-1:0] stage_enable;

  vx_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .line_start(line_start),
      .line_cfg(line_cfg),
      .in_valid(in_valid),
      .in_beat(in_beat),
      .out_valid(out_valid),
      .out_beat(out_beat),
      .report_valid(report_valid),
      .report(report),
      .stage_enable(stage_enable)
  );

  // vectors and schedule
  logic [WORD_W-1:0] words[MAX_WORDS];
  vx_pkg::half_cfg_t cfg_list[MAX_LINES];
  int unsigned start_list[MAX_LINES];
  int unsigned slot_list[MAX_LINES];
  int unsigned beats_list[MAX_LINES];
  int unsigned latency_list[MAX_LINES];
  int unsigned in_base[MAX_LINES];
  int unsigned out_base[MAX_LINES];
  vx_pkg::line_report_t report_list[MAX_LINES];

  string test_name;
  string vector_path;
  int unsigned num_lines;
  int unsigned end_cycle;
  bit has_reset;
  int unsigned reset_cycle;
  int unsigned reset_length;
  int unsigned count_from;
  int unsigned expected_enables[NUM_STAGES];

  // progress and results
  int unsigned cycle;
  int unsigned checked_cycle;
  int unsigned drive_line;
  int unsigned scan_first;
  int unsigned errors;
  int unsigned assertion_errors;
  int unsigned beats_checked;
  int unsigned reports_checked;
  int unsigned reports_expected;
  int unsigned enable_cycles_checked;
  int unsigned seen_enables[NUM_STAGES];
  int unsigned timed_line;
  int unsigned timed_beats;
  int unsigned first_beats_checked;
  int unsigned first_beats_expected;
  int unsigned latency_errors;
  int unsigned window_errors;
  bit finished;

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    line_start = 1'b0;
    line_cfg = '0;
    in_valid = 1'b0;
    in_beat = '0;
    num_lines = 0;
    end_cycle = 0;
    has_reset = 1'b0;
    reset_cycle = 0;
    reset_length = 0;
    count_from = 0;
    cycle = 0;
    checked_cycle = 0;
    drive_line = 0;
    scan_first = 0;
    errors = 0;
    assertion_errors = 0;
    beats_checked = 0;
    reports_checked = 0;
    reports_expected = 0;
    enable_cycles_checked = 0;
    timed_line = 0;
    timed_beats = 0;
    first_beats_checked = 0;
    first_beats_expected = 0;
    latency_errors = 0;
    window_errors = 0;
    finished = 1'b0;
    for (int x = 0; x < NUM_STAGES; x++) begin
      expected_enables[x] = 0;
      seen_enables[x] = 0;
    end
    test_name   = "engine";
    vector_path = "";
  end

  always #(HALF_PERIOD) clk = ~clk;

  function automatic void fail(string message);
    $display("TEST FAILED %s %s", test_name, message);
    $fatal(1, "%s", message);
  endfunction

  function automatic void mismatch(string message);
    errors++;
    if (errors <= MAX_REPORTED) begin
      $display("MISMATCH cycle %0d: %s", checked_cycle, message);
    end
  endfunction

  function automatic int unsigned code_length(vx_pkg::half_cfg_t cfg);
    case (int'(cfg.code))
      0: return 64;
      1: return 128;
      2: return 256;
      default: fail($sformatf("code field %0d has no length", int'(cfg.code)));
    endcase
    return 0;
  endfunction

  // n' = n - 8s, with s at most n/16 units
  function automatic int unsigned line_length(vx_pkg::half_cfg_t cfg);
    int unsigned parent;
    parent = code_length(cfg);
    if (int'(cfg.shortening) > parent / (2 * SHORT_UNIT)) begin
      fail($sformatf("shortening %0d is above the limit of n = %0d", int'(cfg.shortening), parent));
    end
    return parent - SHORT_UNIT * int'(cfg.shortening);
  endfunction

  function automatic int unsigned slot_length(vx_pkg::half_cfg_t cfg);
    int unsigned beats;
    int unsigned patterns;
    beats = line_length(cfg) / BEAT_LANES;
    patterns = 1 << cfg.p;
    return (beats > patterns) ? beats : patterns;
  endfunction

  // first output beat after line_start
  function automatic int unsigned expected_latency(int unsigned slot);
    return 3 * (slot + STAGE_TAIL) + OUTPUT_DELAY;
  endfunction

  // stage windows W_A to W_D of the engine enable count rule
  function automatic int unsigned stage_period(int unsigned l);
    return slot_list[l] + STAGE_TAIL;
  endfunction

  function automatic int unsigned window_start(int unsigned l, int unsigned x);
    return start_list[l] + x * stage_period(l) + STAGE_DELAY;
  endfunction

  function automatic int unsigned stage_window(int unsigned l, int unsigned x);
    int unsigned patterns;
    patterns = 1 << cfg_list[l].p;
    case (x)
      0: return beats_list[l] + 5;
      1: return patterns + 11;
      2: return (patterns + 2 > beats_list[l] + 1) ? patterns + 2 : beats_list[l] + 1;
      default: return beats_list[l] + 5;
    endcase
  endfunction

  // cycle after the report and the last window of line l
  function automatic int unsigned line_end(int unsigned l);
    int unsigned last;
    last = start_list[l] + latency_list[l] + beats_list[l] + 1;
    for (int unsigned x = 0; x < NUM_STAGES; x++) begin
      if (window_start(l, x) + stage_window(l, x) > last) begin
        last = window_start(l, x) + stage_window(l, x);
      end
    end
    return last;
  endfunction

  // a reset cancels every line that started before it
  function automatic bit cancelled(int unsigned l, int unsigned c);
    return has_reset && start_list[l] < reset_cycle && c >= reset_cycle;
  endfunction

  function automatic bit in_reset(int unsigned c);
    return c < RESET_CYCLES || (has_reset && c >= reset_cycle && c < reset_cycle + reset_length);
  endfunction

  // vector file
  task automatic load_vectors();
    int unsigned index;
    int unsigned base;
    int unsigned previous_start;
    int unsigned beats;
    logic [7:0] kind;
    logic [PAYLOAD_W-1:0] payload;

    if (!$value$plusargs("test=%s", test_name)) begin
      fail("no +test plusarg");
    end
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      fail("no +vectors plusarg");
    end
    for (int i = 0; i < MAX_WORDS; i++) begin
      words[i] = '1;
    end
    $readmemh(vector_path, words);

    index = 0;
    previous_start = RESET_CYCLES + WARMUP_CYCLES;
    forever begin
      if (index >= MAX_WORDS) begin
        fail($sformatf("%s has no end record", vector_path));
      end
      kind = words[index][WORD_W-1:PAYLOAD_W];
      payload = words[index][PAYLOAD_W-1:0];
      if (kind == KIND_END) begin
        break;
      end
      case (kind)
        KIND_LINE: begin
          if (num_lines >= MAX_LINES) begin
            fail("too many lines");
          end
          cfg_list[num_lines] = payload[DELTA_W+:CFG_W];
          beats = line_length(cfg_list[num_lines]) / BEAT_LANES;
          start_list[num_lines] = previous_start + int'(payload[DELTA_W-1:0]);
          slot_list[num_lines] = slot_length(cfg_list[num_lines]);
          beats_list[num_lines] = beats;
          latency_list[num_lines] = expected_latency(slot_list[num_lines]);
          base = index + 1;
          for (int b = 0; b < beats; b++) begin
            if (words[base+b][WORD_W-1:PAYLOAD_W] != KIND_IN) begin
              fail($sformatf("line %0d: input beat %0d missing", num_lines, b));
            end
            if (words[base+beats+b][WORD_W-1:PAYLOAD_W] != KIND_OUT) begin
              fail($sformatf("line %0d: output beat %0d missing", num_lines, b));
            end
          end
          if (words[base+2*beats][WORD_W-1:PAYLOAD_W] != KIND_REPORT) begin
            fail($sformatf("line %0d: report missing", num_lines));
          end
          in_base[num_lines] = base;
          out_base[num_lines] = base + beats;
          report_list[num_lines] = words[base+2*beats][REPORT_W-1:0];
          previous_start = start_list[num_lines];
          index = base + 2 * beats + 1;
          num_lines++;
        end
        KIND_RESET: begin
          if (has_reset) begin
            fail("more than one reset record");
          end
          has_reset = 1'b1;
          reset_cycle = previous_start + int'(payload[15:0]);
          reset_length = int'(payload[31:16]);
          previous_start = reset_cycle + reset_length;
          count_from = previous_start;
          index++;
        end
        KIND_ENABLE: begin
          for (int x = 0; x < NUM_STAGES; x++) begin
            expected_enables[x] = int'(payload[COUNT_W*x+:COUNT_W]);
          end
          index++;
        end
        default: fail($sformatf("%s: unknown record %h at word %0d", vector_path, kind, index));
      endcase
    end
    if (num_lines == 0) begin
      fail($sformatf("%s holds no line", vector_path));
    end

    // the schedule must keep the engine's contract
    for (int unsigned l = 0; l < num_lines; l++) begin
      if (!cancelled(l, start_list[l] + latency_list[l])) begin
        first_beats_expected++;
      end
      if (!cancelled(l, start_list[l] + latency_list[l] + beats_list[l])) begin
        reports_expected++;
      end
      if (line_end(l) + DRAIN_CYCLES > end_cycle) begin
        end_cycle = line_end(l) + DRAIN_CYCLES;
      end
      if (l == 0 || cancelled(l - 1, start_list[l])) begin
        continue;
      end
      if (start_list[l] < start_list[l-1] + slot_list[l-1]) begin
        fail($sformatf("line %0d starts too early", l));
      end
      if (slot_list[l] != slot_list[l-1]
          && start_list[l] < start_list[l-1] + latency_list[l-1] + beats_list[l-1]) begin
        fail($sformatf("line %0d changes the slot before the last report", l));
      end
    end
    // the scheduler times its region writes with the package function
    for (int unsigned l = 0; l < num_lines; l++) begin
      if (vx_pkg::engine_latency(slot_list[l]) != latency_list[l]) begin
        latency_errors++;
        mismatch($sformatf(
                 "vx_pkg::engine_latency(%0d) is %0d, expected %0d",
                 slot_list[l],
                 vx_pkg::engine_latency(
                     slot_list[l]
                 ),
                 latency_list[l]
                 ));
        break;
      end
    end
    if (has_reset && reset_cycle + reset_length > end_cycle) begin
      end_cycle = reset_cycle + reset_length + DRAIN_CYCLES;
    end
    if (has_reset) begin
      $display("reset in cycles %0d to %0d", reset_cycle, reset_cycle + reset_length - 1);
    end
    if (end_cycle > WATCHDOG_CYCLES) begin
      fail("the case is longer than the watchdog");
    end
  endtask

  // inputs of cycle c
  task automatic drive_cycle(int unsigned c);
    logic start_now;
    logic valid_now;
    logic [3*32-1:0] noise;
    vx_pkg::half_cfg_t cfg_now;
    vx_pkg::engine_in_t beat_now;

    // idle inputs carry noise
    noise = {$urandom, $urandom, $urandom};
    start_now = 1'b0;
    valid_now = 1'b0;
    cfg_now = noise[CFG_W-1:0];
    beat_now = noise[IN_W-1:0];
    // a line cut by a reset gives way to the next one at once
    while (drive_line < num_lines &&
           (c >= start_list[drive_line] + beats_list[drive_line] || cancelled(
        drive_line, c
    ))) begin
      drive_line++;
    end
    if (drive_line < num_lines && c >= start_list[drive_line] && !cancelled(
            drive_line, c
        ) && !in_reset(
            c
        )) begin
      valid_now = 1'b1;
      beat_now  = words[in_base[drive_line]+c-start_list[drive_line]][IN_W-1:0];
      if (c == start_list[drive_line]) begin
        start_now = 1'b1;
        cfg_now   = cfg_list[drive_line];
      end
    end
    rst_n <= !in_reset(c);
    line_start <= start_now;
    in_valid <= valid_now;
    line_cfg <= cfg_now;
    in_beat <= beat_now;
  endtask

  // outputs of cycle c against the contract and the model
  task automatic check_cycle(int unsigned c);
    logic expect_out;
    logic expect_report;
    logic [NUM_STAGES-1:0] expect_stage;
    int unsigned out_line;
    int unsigned out_index;
    int unsigned report_line;
    int unsigned stage_start;
    int unsigned stage_end;
    int unsigned distance;
    int unsigned nearest_distance[NUM_STAGES];
    int unsigned nearest_line[NUM_STAGES];
    int unsigned out_start;
    string stage_names;
    vx_pkg::engine_out_t expected_beat;
    vx_pkg::line_report_t expected_report;

    checked_cycle = c;
    expect_out = 1'b0;
    expect_report = 1'b0;
    expect_stage = '0;
    out_line = 0;
    out_index = 0;
    report_line = 0;
    stage_names = "ABCD";
    for (int x = 0; x < NUM_STAGES; x++) begin
      nearest_distance[x] = '1;
      nearest_line[x] = 0;
    end

    for (int unsigned l = scan_first; l < num_lines && start_list[l] <= c; l++) begin
      if (cancelled(l, c)) begin
        continue;
      end
      out_start = start_list[l] + latency_list[l];
      if (c >= out_start && c < out_start + beats_list[l]) begin
        expect_out = 1'b1;
        out_line   = l;
        out_index  = c - out_start;
      end
      if (c == out_start + beats_list[l]) begin
        expect_report = 1'b1;
        report_line   = l;
      end
      for (int unsigned x = 0; x < NUM_STAGES; x++) begin
        if (x != 0 && x != STAGE_D && report_list[l].skipped) begin
          continue;
        end
        stage_start = window_start(l, x);
        stage_end   = stage_start + stage_window(l, x);
        if (c >= stage_start && c < stage_end) begin
          expect_stage[x] = 1'b1;
          distance = 0;
        end else begin
          distance = (c < stage_start) ? stage_start - c : c - stage_end + 1;
        end
        if (distance < nearest_distance[x]) begin
          nearest_distance[x] = distance;
          nearest_line[x] = l;
        end
      end
    end
    while (scan_first < num_lines && c >= line_end(
        scan_first
    )) begin
      scan_first++;
    end
    if (in_reset(c)) begin
      expect_out = 1'b0;
      expect_report = 1'b0;
      expect_stage = '0;
    end

    // first beat of every line against the latency
    if (!in_reset(c)) begin
      while (timed_line < num_lines && cancelled(
          timed_line, c
      )) begin
        timed_line++;
        timed_beats = 0;
      end
      if (out_valid === 1'b1 && timed_line < num_lines) begin
        if (timed_beats == 0) begin
          first_beats_checked++;
          if (c != start_list[timed_line] + latency_list[timed_line]) begin
            latency_errors++;
            mismatch($sformatf(
                     "line %0d: first beat %0d cycles after line_start, expected %0d",
                     timed_line,
                     int'(c) - int'(start_list[timed_line]),
                     latency_list[timed_line]
                     ));
          end
        end
        timed_beats++;
        if (timed_beats == beats_list[timed_line]) begin
          timed_line++;
          timed_beats = 0;
        end
      end
    end

    if (out_valid !== expect_out) begin
      mismatch($sformatf(
               "out_valid %b, expected %b (line %0d beat %0d)",
               out_valid,
               expect_out,
               out_line,
               out_index
               ));
    end else if (expect_out) begin
      expected_beat = words[out_base[out_line]+out_index][OUT_W-1:0];
      beats_checked++;
      for (int k = 0; k < BEAT_LANES; k++) begin
        if (out_beat.decision[k] !== expected_beat.decision[k]
            || out_beat.ext[k] !== expected_beat.ext[k]) begin
          mismatch($sformatf(
                   "line %0d position %0d: decision %b ext %0d, expected decision %b ext %0d",
                   out_line,
                   BEAT_LANES * out_index + k,
                   out_beat.decision[k],
                   $signed(
                       out_beat.ext[k]
                   ),
                   expected_beat.decision[k],
                   $signed(
                       expected_beat.ext[k]
                   )
                   ));
        end
      end
    end

    if (report_valid !== expect_report) begin
      mismatch($sformatf(
               "report_valid %b, expected %b (line %0d)", report_valid, expect_report, report_line
               ));
    end else if (expect_report) begin
      expected_report = report_list[report_line];
      reports_checked++;
      if (report !== expected_report) begin
        mismatch($sformatf(
                 "line %0d report: codeword %b eligible %b skipped %b diff %0d, expected %b %b %b %0d",
                 report_line,
                 report.codeword,
                 report.skip_eligible,
                 report.skipped,
                 report.diff_count,
                 expected_report.codeword,
                 expected_report.skip_eligible,
                 expected_report.skipped,
                 expected_report.diff_count
                 ));
      end
    end

    for (int x = 0; x < NUM_STAGES; x++) begin
      if (stage_enable[x] === expect_stage[x]) begin
        continue;
      end
      window_errors++;
      if (nearest_distance[x] == '1) begin
        mismatch($sformatf(
                 "stage %s enable %b, expected %b with no line in flight",
                 stage_names.substr(
                     x, x
                 ),
                 stage_enable[x],
                 expect_stage[x]
                 ));
      end else begin
        mismatch($sformatf(
                 "stage %s enable %b, expected %b (window of line %0d in cycles %0d to %0d)",
                 stage_names.substr(
                     x, x
                 ),
                 stage_enable[x],
                 expect_stage[x],
                 nearest_line[x],
                 window_start(
                     nearest_line[x], x
                 ),
                 window_start(
                     nearest_line[x], x
                 ) + stage_window(
                     nearest_line[x], x
                 ) - 1
                 ));
      end
    end
    enable_cycles_checked++;
    if (c >= count_from) begin
      for (int x = 0; x < NUM_STAGES; x++) begin
        seen_enables[x] += (stage_enable[x] === 1'b1) ? 1 : 0;
      end
    end
  endtask

  task automatic finish_case();
    string stage_names;
    stage_names = "ABCD";
    for (int x = 0; x < NUM_STAGES; x++) begin
      if (seen_enables[x] != expected_enables[x]) begin
        mismatch($sformatf(
                 "stage %s enabled %0d cycles, expected %0d",
                 stage_names.substr(
                     x, x
                 ),
                 seen_enables[x],
                 expected_enables[x]
                 ));
      end
    end
    $display("case %s: %0d lines, %0d reports and %0d beats checked, %0d cycles of stage enables",
             test_name, num_lines, reports_checked, beats_checked, enable_cycles_checked);
    $display("%0d first beats timed, %0d latency and %0d stage enable mismatches",
             first_beats_checked, latency_errors, window_errors);
    $display("enable count A %0d B %0d C %0d D %0d, expected %0d %0d %0d %0d", seen_enables[0],
             seen_enables[1], seen_enables[2], seen_enables[3], expected_enables[0],
             expected_enables[1], expected_enables[2], expected_enables[3]);
    if (reports_checked != reports_expected) begin
      mismatch($sformatf("%0d reports checked, expected %0d", reports_checked, reports_expected));
    end
    if (first_beats_checked != first_beats_expected) begin
      latency_errors++;
      mismatch($sformatf(
               "%0d first beats timed, expected %0d", first_beats_checked, first_beats_expected));
    end
    if (errors != 0 || assertion_errors != 0) begin
      fail($sformatf("%0d mismatches, %0d assertion failures", errors, assertion_errors));
    end
    if (beats_checked == 0) begin
      fail("no beat was checked");
    end
    $display("TEST PASSED %s", test_name);
    finished = 1'b1;
    $finish;
  endtask

  initial begin
    #1;
    rst_n = 1'b0;
    load_vectors();
    forever begin
      @(posedge clk);
      if (cycle > 0) begin
        check_cycle(cycle - 1);
      end
      if (cycle == end_cycle) begin
        finish_case();
      end
      drive_cycle(cycle);
      cycle++;
    end
  end

  // watchdog
  initial begin
    #(2 * HALF_PERIOD * WATCHDOG_CYCLES);
    if (!finished) begin
      fail($sformatf("watchdog after %0d cycles", WATCHDOG_CYCLES));
    end
  end

`ifndef SYNTHESIS
  // stimulus contract
  a_start_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) line_start |-> in_valid)
  else assertion_errors++;

  // output handshake
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out_valid, report_valid, stage_enable}
  ))
  else assertion_errors++;

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_beat))
  else assertion_errors++;

  a_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> !$isunknown(report))
  else assertion_errors++;

  a_report_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> $past(out_valid))
  else assertion_errors++;

  a_report_single :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |=> !report_valid)
  else assertion_errors++;

  a_output_stage_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> stage_enable[STAGE_D])
  else assertion_errors++;

  a_skipped_line_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid && report.skipped |->
                   report.codeword && report.skip_eligible)
  else assertion_errors++;
`endif

endmodule
