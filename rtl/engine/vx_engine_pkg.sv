package vx_engine_pkg;

  import vx_pkg::*;

  // line tags and per-line state
  localparam int unsigned LINE_TAG_W = 4;
  localparam int unsigned NUM_LINE_TAGS = 1 << LINE_TAG_W;
  localparam int unsigned DECISION_TAG_W = 3;
  localparam int unsigned SCAN_TAG_W = 2;
  localparam int unsigned WINDOW_W = 6;
  localparam int unsigned TIME_W = 8;

  // stages
  localparam int unsigned NUM_STAGES = 4;
  localparam int unsigned STAGE_A = 0;
  localparam int unsigned STAGE_B = 1;
  localparam int unsigned STAGE_C = 2;
  localparam int unsigned STAGE_D = 3;

  // pipeline depths behind the stage windows
  localparam int unsigned INTAKE_DEPTH = 2;
  localparam int unsigned SORTER_LATENCY = 3;
  localparam int unsigned BASE_LATENCY = 2;
  localparam int unsigned PATTERN_ISSUE_DEPTH = 1;
  localparam int unsigned SOLVER_LATENCY = 7;
  localparam int unsigned METRIC_DEPTH = 3;
  localparam int unsigned SCAN_DEPTH = 2;
  localparam int unsigned STEP_CLEAR_DEPTH = 1;
  localparam int unsigned REPORT_DEPTH = 1;

  // line buffer rings, in positions
  // Every line takes n positions of each ring and keeps them from its intake
  // to its last read. With lines S apart that is at most six lines of 256 in
  // the soft ring (read in stage D), three in the reliability ring (read in
  // stage B) and three in the competitor ring (stage C to stage D).
  localparam int unsigned SOFT_RING_W = 11;
  localparam int unsigned REL_RING_W = 10;
  localparam int unsigned COMPETITOR_RING_W = 10;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned BEAT_W = POS_W - LANE_W;
  localparam int unsigned SOFT_WORDS = 1 << (SOFT_RING_W - LANE_W);
  localparam int unsigned REL_WORDS = 1 << (REL_RING_W - LANE_W);
  localparam int unsigned COMPETITOR_WORDS = 1 << (COMPETITOR_RING_W - LANE_W);

  // candidate ring, at most three lines of 32 patterns from stage B to the scan in stage C
  localparam int unsigned CANDIDATE_RING_W = 7;
  localparam int unsigned CANDIDATE_DEPTH = 1 << CANDIDATE_RING_W;

  // minimum table, a ring of groups of 64 positions
  // A line holds its groups from its clear at the start of stage B to its
  // transfer in stage C, which is at most three lines of 256 positions.
  localparam int unsigned GROUP_POS_W = 6;
  localparam int unsigned GROUP_SIZE = 1 << GROUP_POS_W;
  localparam int unsigned NUM_GROUPS = 12;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned TABLE_ENTRIES = NUM_GROUPS * GROUP_SIZE;
  localparam int unsigned TABLE_ADDR_W = GROUP_W + GROUP_POS_W;

  // competitor scan slots: L0..L4, the extension position, two corrections
  localparam int unsigned SCAN_SLOTS = 8;
  localparam int unsigned SLOT_EXT = MAX_LRP;
  localparam int unsigned SLOT_CORRECTION = MAX_LRP + 1;

  // no candidate or no competitor, above every metric
  localparam metric_t NO_METRIC = '1;
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned METRIC_LIMIT = MAX_CHANGED * LLR_MAX;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [LINE_TAG_W-1:0] line_tag_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [BEAT_W:0] words_t;

  // settings and ring bases of a line, fixed at its start
  typedef struct packed {
    line_tag_t tag;
    half_cfg_t cfg;
    words_t words;
    window_t period;
    logic [SOFT_RING_W-1:0] pos_base;
    logic [CANDIDATE_RING_W-1:0] candidate_base;
    logic [GROUP_W-1:0] group_base;
    logic skip_eligible;
    logic skipped;
  } line_info_t;

  // intake results of a line
  typedef struct packed {
    pos_t [MAX_LRP-1:0] lrp_pos;
    rel_t [MAX_LRP-1:0] lrp_rel;
    syndrome_t syndrome;
    rel_t ext_rel;
  } intake_result_t;

  // stored candidate
  typedef struct packed {
    logic ok;
    metric_t metric;
    logic [1:0] corr_valid;
    logic [1:0][POS_W-1:0] corr_pos;
    logic ext_changed;
  } candidate_t;

  // best candidate of a line
  typedef struct packed {
    logic found;
    logic [PATTERN_W-1:0] index;
    candidate_t candidate;
  } decision_t;

  // scanned competitors of a line
  typedef struct packed {
    logic [SCAN_SLOTS-1:0] valid;
    logic [SCAN_SLOTS-1:0] changed;
    pos_t [SCAN_SLOTS-1:0] pos;
    metric_t [SCAN_SLOTS-1:0] metric;
  } scan_result_t;

  // words of a line, n'/8, at the width of the engine
  function automatic words_t line_word_count(code_e code, short_t shortening);
    return words_t'(line_words(code, shortening));
  endfunction

  // cycles from the start of one stage of a line to the start of the next
  function automatic window_t stage_period(words_t words, logic [P_W-1:0] p);
    int unsigned patterns;
    patterns = 1 << p;
    return window_t'(((int'(words) > patterns) ? int'(words) : patterns) + ENGINE_STAGE_TAIL);
  endfunction

  // enabled cycles of one stage for one line, from the stage start
  // Each window ends with the last clock edge that the line needs, which
  // also clears every valid flag of the line in that stage. Nothing is left
  // in flight when the clock stops.
  function automatic window_t stage_window(int unsigned stage, words_t words, logic [P_W-1:0] p);
    int unsigned beats;
    int unsigned patterns;
    int unsigned intake;
    int unsigned scan;
    int unsigned copy;
    beats = int'(words);
    patterns = 1 << p;
    case (stage)
      STAGE_A: begin
        intake = INTAKE_DEPTH + ((SORTER_LATENCY > BASE_LATENCY) ? SORTER_LATENCY : BASE_LATENCY);
        return window_t'(beats + intake);
      end
      STAGE_B: return window_t'(patterns + PATTERN_ISSUE_DEPTH + SOLVER_LATENCY + METRIC_DEPTH);
      STAGE_C: begin
        scan = patterns + SCAN_DEPTH;
        copy = beats + STEP_CLEAR_DEPTH;
        return window_t'((scan > copy) ? scan : copy);
      end
      default: return window_t'(beats + ENGINE_OUT_DELAY + REPORT_DEPTH);
    endcase
  endfunction

  // minimum table groups of a line
  function automatic logic [GROUP_W-1:0] line_groups(words_t words);
    return GROUP_W'((words + words_t'(GROUP_SIZE / LANES - 1)) >> (GROUP_POS_W - LANE_W));
  endfunction

  function automatic pos_t ext_position(words_t words);
    return pos_t'({words, LANE_W'(0)} - 1'b1);
  endfunction

endpackage
