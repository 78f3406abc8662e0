module tb_tpc;
  import vx_pkg::*;

  localparam int unsigned MAX_LLR = 1703936;
  localparam int unsigned MAX_OUT = 393216;
  localparam int unsigned MAX_ENGINE = 131072;
  localparam int unsigned MAX_BLOCKS = 416;
  localparam int unsigned MAX_ENC = 16384;
  localparam int unsigned MAX_NOISE = 524288;
  localparam int unsigned MAX_RET = 262144;
  localparam int unsigned RET_W = 128;
  localparam int unsigned PLAN_WORDS = 50;
  localparam int unsigned MAX_HINT = 65536;
  localparam int unsigned MAX_HINT_PAIRS = 16;
  localparam int unsigned ENGINE_W = NUM_ENGINES * $bits(engine_out_t);
  localparam int unsigned ENGINE_ROW_W = ENGINE_W + 32;
  localparam int unsigned ENGINE_MASK = ENGINE_W;
  localparam int unsigned ENGINE_COLUMN = ENGINE_W + NUM_ENGINES;
  localparam int unsigned MAX_REFUSED = 64;
  localparam int unsigned MAX_RATE_GROUPS = 32;
  localparam int unsigned DETAIL_ERRORS = 4;
  localparam logic [31:0] NONE = 32'hffff_ffff;
  localparam int unsigned CHANNEL_SCALE = 8;

  // plan words
  localparam int unsigned PLAN_NUM_LLR = 0;
  localparam int unsigned PLAN_NUM_DEC_BLOCKS = 1;
  localparam int unsigned PLAN_NUM_OUT = 2;
  localparam int unsigned PLAN_NUM_ENGINE = 3;
  localparam int unsigned PLAN_NUM_ENC_BLOCKS = 4;
  localparam int unsigned PLAN_NUM_ENC_IN = 5;
  localparam int unsigned PLAN_NUM_ENC_OUT = 6;
  localparam int unsigned PLAN_LOOP = 7;
  localparam int unsigned PLAN_NUM_RESETS = 8;
  localparam int unsigned PLAN_MEASURE_FIRST = 9;
  localparam int unsigned PLAN_MEASURE_COUNT = 10;
  localparam int unsigned PLAN_WATCHDOG = 11;
  localparam int unsigned PLAN_LLR_VALID = 12;
  localparam int unsigned PLAN_DEC_READY = 13;
  localparam int unsigned PLAN_ENC_VALID = 14;
  localparam int unsigned PLAN_ENC_READY = 15;
  localparam int unsigned PLAN_BLOCK_BUDGET = 16;
  localparam int unsigned PLAN_STATS = 17;
  localparam int unsigned PLAN_NUM_NOISE = 25;
  localparam int unsigned PLAN_IRQ_STATUS = 26;
  localparam int unsigned PLAN_IRQ_ENABLE = 27;
  localparam int unsigned PLAN_REGISTER_CHECKS = 28;
  localparam int unsigned PLAN_SHADOW_RACES = 29;
  localparam int unsigned PLAN_POWER_BLOCKS = 30;
  localparam int unsigned PLAN_POWER_ENABLE = 31;
  localparam int unsigned PLAN_BASELINE_ENABLE = 32;
  localparam int unsigned PLAN_ENC_FRAMING_TAG = 33;
  localparam int unsigned PLAN_ENABLE_READS = 34;
  localparam int unsigned PLAN_REFUSED_PUSHES = 35;
  localparam int unsigned PLAN_RATE_GROUPS = 36;
  localparam int unsigned PLAN_NUM_RET = 37;
  localparam int unsigned PLAN_STAT_RETURNED = 38;
  localparam int unsigned PLAN_RET_READY = 39;
  localparam int unsigned PLAN_RET_HOLD_FRAME = 40;
  localparam int unsigned PLAN_RET_HOLD_CYCLES = 41;
  localparam int unsigned PLAN_RET_LOOP = 42;
  localparam int unsigned PLAN_DEC_HOLDS = 43;
  localparam int unsigned PLAN_NUM_HINT = 44;
  localparam int unsigned PLAN_HINT_VALID = 45;
  localparam int unsigned PLAN_STAT_HINTED = 46;
  localparam int unsigned PLAN_HINT_PAIRS = 47;
  localparam int unsigned PLAN_HINT_FINAL = 48;
  localparam int unsigned PLAN_HINT_BOUND_MIN = 49;

  // streams that can trigger a reset
  localparam int unsigned STREAM_LLR = 0;
  localparam int unsigned STREAM_DEC_OUT = 1;
  localparam int unsigned STREAM_ENC_IN = 2;
  localparam int unsigned STREAM_ENC_OUT = 3;
  localparam int unsigned STREAM_RET = 4;
  localparam int unsigned STREAM_HINT = 5;

  // block flags from the model
  localparam int unsigned FLAG_EARLY_EXIT = 0;
  localparam int unsigned FLAG_ZERO_EXIT = 1;
  localparam int unsigned FLAG_NOT_CONVERGED = 2;
  localparam int unsigned FLAG_REDUCED = 3;
  localparam int unsigned FLAG_SKIPPED = 4;
  localparam int unsigned FLAG_OVERLOAD = 5;
  localparam int unsigned FLAG_EARLY_TLAST = 6;
  localparam int unsigned FLAG_CUT_BY_TUSER = 7;
  localparam int unsigned FLAG_MISSING_TLAST = 8;
  localparam int unsigned FLAG_LONG = 9;
  localparam int unsigned FLAG_STRAY_BEFORE = 10;
  localparam int unsigned FLAG_SUCCESS = 11;
  localparam int unsigned FLAG_CODES = 16;
  localparam int unsigned FLAG_ROW_SHORT = 20;
  localparam int unsigned FLAG_COL_SHORT = 21;
  localparam int unsigned FLAG_ROW_ODD = 22;
  localparam int unsigned FLAG_COL_ODD = 23;
  localparam int unsigned FLAG_SIZE_CHANGE = 24;
  localparam int unsigned FLAG_RETURN_EN = 25;
  localparam int unsigned FLAG_RETURN_FRAME = 26;

  // hint beat marks and per-block hint flags from the model
  localparam int unsigned MARK_DROP = 0;
  localparam int unsigned MARK_STALL = 1;
  localparam int unsigned HINT_ENABLED = 0;
  localparam int unsigned HINT_MATCHED = 1;
  localparam int unsigned HINT_MISMATCH = 2;
  localparam int unsigned HINT_FRAMING = 3;
  localparam int unsigned HINT_COUNT_HIGH = 4;
  localparam int unsigned HINT_EARLY_TLAST = 5;
  localparam int unsigned HINT_MISSING_TLAST = 6;
  localparam int unsigned HINT_CUT = 7;
  localparam int unsigned HINT_OVERLOAD = 8;
  localparam int unsigned HINT_TRACKS_32 = 9;
  localparam int unsigned HINT_BOUND = 10;
  localparam int unsigned HINT_HINTED = 11;
  localparam int unsigned HINT_FIRST_BEAT_BOUND = 4;

  // refused push rows
  localparam int unsigned REFUSED_KIND = 224;
  localparam int unsigned REFUSED_REASON = 228;
  localparam int unsigned REFUSED_ERROR = 232;
  localparam int unsigned REASON_SHORTENING = 0;
  localparam int unsigned REASON_STRIDE = 1;

  // encoder input beat fields
  localparam int unsigned ENC_BEAT_W = 84;
  localparam int unsigned ENC_USER = 64;
  localparam int unsigned ENC_LAST = 65;
  localparam int unsigned ENC_EVENT = 66;
  localparam int unsigned ENC_EVENT_TAG = 68;

  // llr beat kinds, KIND_END marking the beat at which the input unit ends a block
  localparam int unsigned KIND_USER = 0;
  localparam int unsigned KIND_LAST = 1;
  localparam int unsigned KIND_END = 2;
  localparam logic [7:0] KIND_RESET = 8'h10;

  // reset table rows
  localparam int unsigned MAX_RESETS = 16;
  localparam int unsigned RESET_STREAM = 32;
  localparam int unsigned RESET_TAIL = 40;
  localparam int unsigned RESET_APB = 41;
  localparam int unsigned RESET_DRAIN = 42;
  localparam int unsigned RESET_DEC_FIRST = 64;
  localparam int unsigned RESET_ENC_FIRST = 96;
  localparam int unsigned RESET_HINT_LIMIT = 128;
  localparam int unsigned RESET_APB_WAIT = 200;

  // register map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CONFIG = 12'h004;
  localparam logic [11:0] ADDR_DEC_DESC0 = 12'h010;
  localparam logic [11:0] ADDR_DEC_PUSH = 12'h024;
  localparam logic [11:0] ADDR_ENC_DESC0 = 12'h030;
  localparam logic [11:0] ADDR_ENC_PUSH = 12'h038;
  localparam logic [11:0] ADDR_QUEUE_LEVEL = 12'h040;
  localparam logic [11:0] ADDR_ERROR = 12'h044;
  localparam logic [11:0] ADDR_ENC_FRAMING_TAG = 12'h048;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h050;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h054;
  localparam logic [11:0] ADDR_STAT = 12'h060;
  localparam logic [11:0] ADDR_STAT_RETURNED = 12'h080;
  localparam logic [11:0] ADDR_STAT_HINTED = 12'h084;
  localparam logic [11:0] ADDR_LAST_STATUS = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h5658_0103;
  localparam logic [31:0] CONFIG_VALUE = 32'h0000_0410;
  localparam int unsigned STAT_COUNT = 8;
  localparam int unsigned LAST_STATUS_WORDS = 2 * STATUS_BEATS;
  localparam int unsigned STAT_ENABLE_LO = 6;
  localparam int unsigned STAT_ENABLE_HI = 7;

  // error and interrupt bits
  localparam int unsigned ERROR_DEC_FULL = 0;
  localparam int unsigned ERROR_DEC_INVALID = 1;
  localparam int unsigned ERROR_ENC_FULL = 2;
  localparam int unsigned ERROR_ENC_INVALID = 3;
  localparam int unsigned ERROR_ENC_FRAMING = 4;
  localparam int unsigned IRQ_DEC_DONE = 0;
  localparam int unsigned IRQ_DEC_FAIL = 1;
  localparam int unsigned IRQ_ENC_DONE = 2;
  localparam int unsigned IRQ_ERROR = 3;
  localparam int unsigned IRQ_W = 4;

  logic clk;
  logic rst_n;

  // every check and every driver of the testbench waits for the first edge in reset
  logic started;
  logic tb_rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic s_llr_tvalid;
  logic s_llr_tready;
  logic [AXIS_IN_W-1:0] s_llr_tdata;
  logic s_llr_tuser;
  logic s_llr_tlast;

  logic s_hint_tvalid;
  logic s_hint_tready;
  logic [AXIS_HINT_W-1:0] s_hint_tdata;
  logic s_hint_tuser;
  logic s_hint_tlast;

  logic m_dec_tvalid;
  logic m_dec_tready;
  logic [AXIS_OUT_W-1:0] m_dec_tdata;
  logic [OUT_USER_W-1:0] m_dec_tuser;
  logic m_dec_tlast;

  logic m_ret_tvalid;
  logic m_ret_tready;
  logic [RET_W-1:0] m_ret_tdata;
  logic m_ret_tuser;
  logic m_ret_tlast;

  logic s_enc_tvalid;
  logic s_enc_tready;
  logic [AXIS_OUT_W-1:0] s_enc_tdata;
  logic s_enc_tuser;
  logic s_enc_tlast;

  logic m_enc_tvalid;
  logic m_enc_tready;
  logic [AXIS_OUT_W-1:0] m_enc_tdata;
  logic m_enc_tuser;
  logic m_enc_tlast;

  vx_tpc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .s_llr_tvalid(s_llr_tvalid),
      .s_llr_tready(s_llr_tready),
      .s_llr_tdata(s_llr_tdata),
      .s_llr_tuser(s_llr_tuser),
      .s_llr_tlast(s_llr_tlast),
      .s_hint_tvalid(s_hint_tvalid),
      .s_hint_tready(s_hint_tready),
      .s_hint_tdata(s_hint_tdata),
      .s_hint_tuser(s_hint_tuser),
      .s_hint_tlast(s_hint_tlast),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready),
      .m_dec_tdata(m_dec_tdata),
      .m_dec_tuser(m_dec_tuser),
      .m_dec_tlast(m_dec_tlast),
      .m_ret_tvalid(m_ret_tvalid),
      .m_ret_tready(m_ret_tready),
      .m_ret_tdata(m_ret_tdata),
      .m_ret_tuser(m_ret_tuser),
      .m_ret_tlast(m_ret_tlast),
      .s_enc_tvalid(s_enc_tvalid),
      .s_enc_tready(s_enc_tready),
      .s_enc_tdata(s_enc_tdata),
      .s_enc_tuser(s_enc_tuser),
      .s_enc_tlast(s_enc_tlast),
      .m_enc_tvalid(m_enc_tvalid),
      .m_enc_tready(m_enc_tready),
      .m_enc_tdata(m_enc_tdata),
      .m_enc_tuser(m_enc_tuser),
      .m_enc_tlast(m_enc_tlast)
  );

  // vectors
  logic [31:0] plan[PLAN_WORDS];
  logic [135:0] llr_in[MAX_LLR];
  logic [159:0] dec_desc[MAX_BLOCKS];
  logic [127:0] dec_block[MAX_BLOCKS];
  logic [31:0] dec_flags[MAX_BLOCKS];
  logic [67:0] dec_out[MAX_OUT];
  logic [ENGINE_ROW_W-1:0] engine_expect[MAX_ENGINE];
  logic [239:0] refused_rows[MAX_REFUSED];
  logic [95:0] rate_rows[MAX_RATE_GROUPS];
  logic [63:0] enc_desc[MAX_BLOCKS];
  logic [127:0] enc_block[MAX_BLOCKS];
  logic [ENC_BEAT_W-1:0] enc_in[MAX_ENC];
  logic [67:0] enc_out[MAX_ENC];
  logic [7:0] noise[MAX_NOISE];
  logic [159:0] reset_table[MAX_RESETS];
  logic [127:0] ret_block[MAX_BLOCKS];
  logic [RET_W+1:0] ret_out[MAX_RET];
  logic [64:0] dec_hold_table[MAX_BLOCKS];
  logic dec_released[MAX_BLOCKS];
  logic [95:0] hint_table[MAX_BLOCKS];
  logic [63:0] hint_pairs[MAX_HINT_PAIRS];

  string test_name;
  string vector_folder;
  string case_folder;

  int unsigned num_llr;
  int unsigned num_dec_blocks;
  int unsigned num_out;
  int unsigned num_engine;
  int unsigned num_enc_blocks;
  int unsigned num_enc_in;
  int unsigned num_enc_out;
  int unsigned num_refused;
  int unsigned num_rate_groups;
  int unsigned num_ret;
  int unsigned num_hint;
  int unsigned num_hint_pairs;
  logic loop_mode;

  // the pending reset, and the first blocks and beats after the last one taken
  int unsigned num_resets;
  int unsigned reset_index;
  int unsigned reset_stream;
  int unsigned reset_beat;
  logic reset_apb;
  logic reset_tail;
  logic reset_drain;
  int unsigned reset_markers[MAX_RESETS];
  int unsigned dec_section_end;
  int unsigned enc_section_end;
  int unsigned first_after_reset;
  int unsigned enc_first_after_reset;
  int unsigned enc_post_in;
  int unsigned enc_post_out;
  int unsigned watchdog_cycles;
  int unsigned max_errors;
  int unsigned power_blocks;
  // engine beats are compared unless the test turns that off
  int unsigned engine_check;
  logic [IRQ_W-1:0] irq_enable_setting;

  function automatic int unsigned out_start(int unsigned block);
    return int'(dec_block[block][31:0]);
  endfunction

  function automatic int unsigned out_count(int unsigned block);
    return int'(dec_block[block][63:32]);
  endfunction

  function automatic int unsigned engine_start(int unsigned block);
    return int'(dec_block[block][95:64]);
  endfunction

  function automatic int unsigned engine_count(int unsigned block);
    return int'(dec_block[block][127:96]);
  endfunction

  function automatic int unsigned engine_block(int unsigned entry);
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (entry < engine_start(b) + engine_count(b)) return b;
    end
    return num_dec_blocks;
  endfunction

  function automatic int unsigned enc_in_start(int unsigned block);
    return int'(enc_block[block][31:0]);
  endfunction

  function automatic int unsigned enc_out_start(int unsigned block);
    return int'(enc_block[block][95:64]);
  endfunction

  // first status beat of a decoded block
  function automatic int unsigned status_start(int unsigned block);
    return out_start(block) + out_count(block) - STATUS_BEATS;
  endfunction

  // return frame of a block, and the llr beats of the next round and its channel in the loop
  function automatic int unsigned ret_start(int unsigned block);
    if (block >= num_dec_blocks) return num_ret;
    return int'(ret_block[block][31:0]);
  endfunction

  function automatic int unsigned ret_count(int unsigned block);
    return int'(ret_block[block][63:32]);
  endfunction

  function automatic logic [31:0] ret_derived(int unsigned block);
    return ret_block[block][95:64];
  endfunction

  function automatic int unsigned ret_channel(int unsigned block);
    return int'(ret_block[block][127:96]);
  endfunction

  // decoded output holds: shortest hold, limit for the frame, and full ready outside the hold
  function automatic int unsigned dec_hold_min(int unsigned block);
    if (block >= num_dec_blocks) return 0;
    return int'(dec_hold_table[block][31:0]);
  endfunction

  function automatic int unsigned dec_hold_limit(int unsigned block);
    return int'(dec_hold_table[block][63:32]);
  endfunction

  function automatic logic dec_steady(int unsigned block);
    return block < num_dec_blocks && dec_hold_table[block][64];
  endfunction

  function automatic logic dec_held(int unsigned block);
    return dec_hold_min(block) != 0 && !dec_released[block];
  endfunction

  function automatic int unsigned next_frame_block(int unsigned block);
    for (int unsigned b = block; b < num_dec_blocks; b++) begin
      if (ret_count(b) != 0) return b;
    end
    return num_dec_blocks;
  endfunction

  // the llr source stops at the next round that is still to be formed
  function automatic int unsigned next_loop_gate(int unsigned block);
    for (int unsigned b = block; b < num_dec_blocks; b++) begin
      if (ret_derived(b) != NONE) return int'(ret_derived(b));
    end
    return num_llr;
  endfunction

  // hint list of a block: enable, the hint beats of its take and its flags
  function automatic logic hint_enabled(int unsigned block);
    return block < num_dec_blocks && dec_desc[block][30];
  endfunction

  function automatic logic [31:0] hint_flags(int unsigned block);
    return block < num_dec_blocks ? hint_table[block][63:32] : '0;
  endfunction

  function automatic logic [31:0] hint_end(int unsigned block);
    return block < num_dec_blocks ? hint_table[block][31:0] : NONE;
  endfunction

  function automatic int unsigned dec_out_limit(int unsigned block);
    return block < num_dec_blocks ? out_start(block) : num_out;
  endfunction

  // scoreboard state, every variable set at time zero
  int unsigned cycle;
  int unsigned apb_errors;
  int unsigned apb_checks;
  int unsigned out_errors;
  int unsigned out_checks;
  int unsigned engine_errors;
  int unsigned engine_checks;
  int unsigned enc_errors;
  int unsigned enc_checks;
  int unsigned irq_errors;
  int unsigned irq_checks;
  int unsigned assert_errors;
  logic reset_request;
  logic reset_late;
  logic reset_taken;
  int unsigned resets_done;
  int unsigned resets_handled;
  logic apb_aborted;
  int unsigned release_edges;
  logic ports_closed;

  int unsigned llr_pointer;
  int unsigned llr_available;
  logic llr_drop_tail;
  logic llr_reset_seen;
  logic llr_marker_held;
  int unsigned llr_hold_cycles;
  logic dec_late_take;
  logic llr_enabled;
  int unsigned reset_marker;
  int unsigned llr_valid_percent;
  int unsigned dec_ready_percent;
  int unsigned enc_valid_percent;
  int unsigned enc_ready_percent;
  int unsigned hint_valid_percent;

  int unsigned out_pointer;
  int unsigned out_block;
  int unsigned dec_blocks_done;
  logic dec_jumped;
  int unsigned first_beat_cycle[MAX_BLOCKS];
  int unsigned engine_pointer;
  logic engine_jumped;

  int unsigned enc_in_pointer;
  int unsigned enc_out_pointer;
  int unsigned enc_blocks_done;
  logic enc_drop_tail;
  logic enc_reset_seen;
  logic enc_enabled;
  logic enc_jumped;
  int unsigned noise_pointer;

  int unsigned dec_pushed;
  int unsigned enc_pushed;
  int unsigned status_checked;
  logic finished;

  // hint source state, and the records still to come of the last header taken
  int unsigned hint_pointer;
  int unsigned hint_limit;
  logic [5:0] hint_marks;
  logic hint_holding;
  int unsigned hint_hold_length;
  int unsigned hint_records_left;
  int unsigned hint_errors;

  // stream positions at the reset, for the cover points
  logic llr_in_block;
  logic dec_out_in_block;
  logic enc_in_in_block;
  logic enc_out_in_block;
  logic ret_in_block;
  logic [5:0] reset_mid;
  logic reset_sampled;

  // interrupt and error expectations
  logic [IRQ_W-1:0] irq_status_model;
  logic [IRQ_W-1:0] irq_enable_model;
  logic [4:0] error_model;
  logic [4:0] expected_refusal;
  logic irq_expected;
  logic irq_cleared;

  // last status shadow races
  int unsigned shadow_races;
  int unsigned races_done;
  logic race_armed;
  logic race_release;
  int unsigned races_reached;
  int unsigned races_reached_seen;
  logic [5:0] counter_moved;

  // pushes refused on purpose
  int unsigned dec_full_refusals;
  int unsigned enc_full_refusals;
  int unsigned invalid_refusals;
  int unsigned refusals_seen[5];
  int unsigned shortening_refusals;
  int unsigned stride_refusals;

  // enable counts of the power test, taken from the status beats
  longint unsigned power_enable_rtl;
  longint unsigned baseline_enable_rtl;

  logic block_done_pulse;
  logic [31:0] block_done_flags;
  logic [31:0] block_done_hints;

  int unsigned stream_errors[6];

  // encoder framing events, each checked over APB before the next block is let in
  localparam int unsigned ENC_FRAMING_SETTLE = 4;
  int unsigned framing_seen;
  int unsigned framing_checked;
  int unsigned framing_settle;
  logic [15:0] framing_tag_seen[MAX_BLOCKS];

  // stress settings, read from stress.hex where a test has one
  localparam int unsigned STRESS_WORDS = 16;
  localparam int unsigned STRESS_PERIOD = 0;
  localparam int unsigned STRESS_LOW = 1;
  localparam int unsigned STRESS_HIGH = 5;
  localparam int unsigned STRESS_FULL_PUSHES = 9;
  localparam int unsigned STRESS_READ_PERIOD = 10;
  localparam int unsigned STRESS_QUEUE_CHECKS = 11;
  localparam int unsigned STRESS_RET_LOW = 12;
  localparam int unsigned STRESS_RET_HIGH = 13;
  localparam int unsigned STRESS_HINT_LOW = 14;
  localparam int unsigned STRESS_HINT_HIGH = 15;
  logic [31:0] stress[STRESS_WORDS];
  logic [31:0] enc_push_delay[MAX_BLOCKS];
  int unsigned percent_period;
  int unsigned full_pushes;
  int unsigned full_pushes_done;
  int unsigned section_rounds;
  int unsigned read_period;
  int unsigned next_random_read;
  int unsigned random_reads_done;
  logic queue_checks;
  logic source_hold;
  int unsigned dec_queue_model;
  int unsigned enc_queue_model;
  int unsigned enc_stall_cycles;
  int unsigned delayed_pushes;
  int unsigned queue_errors;

  // Registers take a sent block one edge after its last beat, and
  // QUEUE_LEVEL takes a push two edges after its transfer.
  int unsigned dec_done_register;
  int unsigned enc_done_register;
  int unsigned dec_level_register;
  int unsigned enc_level_register;
  logic [IRQ_W-2:0] block_done_previous;
  logic framing_previous;
  logic dec_push_queued;
  logic enc_push_queued;

  // register view in the cycle in which the last APB access completed
  int unsigned read_dec_done;
  int unsigned read_enc_done;
  int unsigned read_dec_level;
  int unsigned read_enc_level;
  logic [IRQ_W-1:0] read_irq_status;
  logic [4:0] read_error;
  int unsigned read_ret_done;

  // return output
  int unsigned ret_pointer;
  int unsigned ret_frame_block;
  int unsigned ret_frames_done;
  int unsigned ret_done_register;
  int unsigned ret_checked;
  int unsigned ret_errors;
  int unsigned ret_checks;
  int unsigned ret_ready_percent;
  logic ret_jumped;
  logic ret_done_pulse;
  int unsigned ret_last_cycle;
  int unsigned loop_errors;
  int unsigned loop_beats;

  // a return output held back by the host
  int unsigned ret_hold_frame;
  int unsigned ret_hold_cycles;
  int unsigned ret_hold_left;
  int unsigned ret_hold_block;
  int unsigned llr_stall_run;
  logic ret_hold_active;
  logic ret_hold_done;

  // decoded outputs held back by the host until their frames are sent
  int unsigned dec_holds;
  int unsigned dec_holds_done;
  int unsigned dec_hold_offered;
  int unsigned dec_hold_frame_at;

  // enable counter pairs read while blocks decode
  int unsigned enable_reads;
  int unsigned enable_reads_done;
  int unsigned llr_blocks_started;
  int unsigned last_engine_cycle;
  int unsigned next_enable_read;
  longint unsigned enable_previous;

  initial begin
    cycle = 0;
    apb_errors = 0;
    apb_checks = 0;
    out_errors = 0;
    out_checks = 0;
    engine_errors = 0;
    engine_checks = 0;
    enc_errors = 0;
    enc_checks = 0;
    irq_errors = 0;
    irq_checks = 0;
    assert_errors = 0;
    reset_request = 1'b0;
    reset_late = 1'b0;
    reset_taken = 1'b0;
    resets_done = 0;
    resets_handled = 0;
    reset_index = 0;
    first_after_reset = 0;
    enc_first_after_reset = 0;
    enc_post_in = 0;
    enc_post_out = 0;
    apb_aborted = 1'b0;
    release_edges = 0;
    llr_pointer = 0;
    llr_available = 0;
    llr_drop_tail = 1'b0;
    llr_reset_seen = 1'b0;
    llr_marker_held = 1'b0;
    llr_hold_cycles = 0;
    llr_enabled = 1'b0;
    reset_marker = 0;
    out_pointer = 0;
    out_block = 0;
    dec_blocks_done = 0;
    dec_jumped = 1'b0;
    engine_pointer = 0;
    engine_jumped = 1'b0;
    enc_in_pointer = 0;
    enc_out_pointer = 0;
    enc_blocks_done = 0;
    enc_drop_tail = 1'b0;
    enc_reset_seen = 1'b0;
    enc_enabled = 1'b0;
    enc_jumped = 1'b0;
    noise_pointer = 0;
    dec_pushed = 0;
    enc_pushed = 0;
    status_checked = 0;
    finished = 1'b0;
    llr_in_block = 1'b0;
    dec_out_in_block = 1'b0;
    enc_in_in_block = 1'b0;
    enc_out_in_block = 1'b0;
    reset_mid = '0;
    reset_sampled = 1'b0;
    irq_status_model = '0;
    irq_enable_model = '0;
    error_model = '0;
    expected_refusal = '0;
    irq_cleared = 1'b0;
    races_done = 0;
    race_armed = 1'b0;
    race_release = 1'b0;
    races_reached = 0;
    races_reached_seen = 0;
    counter_moved = '0;
    dec_full_refusals = 0;
    enc_full_refusals = 0;
    invalid_refusals = 0;
    for (int unsigned i = 0; i < 5; i++) refusals_seen[i] = 0;
    shortening_refusals = 0;
    stride_refusals = 0;
    power_enable_rtl = 0;
    baseline_enable_rtl = 0;
    block_done_pulse = 1'b0;
    block_done_flags = '0;
    block_done_hints = '0;
    framing_seen = 0;
    framing_checked = 0;
    framing_settle = 0;
    enable_reads_done = 0;
    llr_blocks_started = 0;
    last_engine_cycle = 0;
    next_enable_read = 0;
    enable_previous = 0;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) first_beat_cycle[b] = 0;
    full_pushes_done = 0;
    section_rounds = 0;
    next_random_read = 0;
    random_reads_done = 0;
    source_hold = 1'b0;
    dec_queue_model = 0;
    enc_queue_model = 0;
    enc_stall_cycles = 0;
    delayed_pushes = 0;
    queue_errors = 0;
    read_dec_done = 0;
    read_enc_done = 0;
    read_dec_level = 0;
    read_enc_level = 0;
    read_irq_status = '0;
    read_error = '0;
    dec_done_register = 0;
    enc_done_register = 0;
    dec_level_register = 0;
    enc_level_register = 0;
    block_done_previous = '0;
    framing_previous = 1'b0;
    dec_push_queued = 1'b0;
    enc_push_queued = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    s_llr_tvalid = 1'b0;
    m_dec_tready = 1'b0;
    s_enc_tvalid = 1'b0;
    m_enc_tready = 1'b0;
    m_ret_tready = 1'b0;
    ret_in_block = 1'b0;
    read_ret_done = 0;
    ret_pointer = 0;
    ret_frames_done = 0;
    ret_done_register = 0;
    ret_checked = 0;
    ret_errors = 0;
    ret_checks = 0;
    ret_jumped = 1'b0;
    ret_done_pulse = 1'b0;
    ret_last_cycle = 0;
    loop_errors = 0;
    loop_beats = 0;
    ret_hold_left = 0;
    ret_hold_block = 0;
    llr_stall_run = 0;
    ret_hold_active = 1'b0;
    ret_hold_done = 1'b0;
    dec_holds_done = 0;
    dec_hold_offered = 0;
    dec_hold_frame_at = NONE;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) dec_released[b] = 1'b0;
  end

  task automatic fail_now(string reason);
    $display("TEST FAILED %s %s", test_name, reason);
    $fatal(1);
  endtask

  // stress.hex and enc_push.hex are optional, and a test without them runs at fixed rates
  task automatic read_stress();
    int file;
    for (int unsigned i = 0; i < STRESS_WORDS; i++) stress[i] = '0;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) enc_push_delay[b] = NONE;
    file = $fopen({case_folder, "/stress.hex"}, "r");
    if (file != 0) begin
      $fclose(file);
      for (int unsigned i = 0; i < STRESS_WORDS; i++) stress[i] = 'x;
      $readmemh({case_folder, "/stress.hex"}, stress);
      if ($isunknown(stress[STRESS_WORDS-1]))
        fail_now({"cannot read ", case_folder, "/stress.hex"});
      $readmemh({case_folder, "/enc_push.hex"}, enc_push_delay);
      if (num_enc_blocks != 0 && $isunknown(enc_push_delay[num_enc_blocks-1])) begin
        fail_now("encoder push delays incomplete");
      end
    end
    percent_period = stress[STRESS_PERIOD];
    full_pushes = stress[STRESS_FULL_PUSHES];
    read_period = stress[STRESS_READ_PERIOD];
    queue_checks = stress[STRESS_QUEUE_CHECKS][0];
  endtask

  // the llr marker that ends each section, one per reset
  task automatic find_reset_markers();
    int unsigned found;
    found = 0;
    for (int unsigned i = 0; i < num_llr; i++) begin
      if (llr_in[i][135:128] == KIND_RESET) begin
        if (found < MAX_RESETS) reset_markers[found] = i;
        found++;
      end
    end
    if (found != num_resets) begin
      fail_now($sformatf("%0d reset markers in the llr vectors for %0d resets", found, num_resets));
    end
  endtask

  // trigger of the next reset, and the blocks that may be pushed before it
  function automatic void pending_reset();
    if (reset_index < num_resets) begin
      reset_beat = reset_table[reset_index][31:0];
      reset_stream = 32'(reset_table[reset_index][RESET_STREAM+:8]);
      reset_apb = reset_table[reset_index][RESET_APB];
      reset_drain = reset_table[reset_index][RESET_DRAIN];
      dec_section_end = reset_table[reset_index][RESET_DEC_FIRST+:32];
      enc_section_end = reset_table[reset_index][RESET_ENC_FIRST+:32];
    end else begin
      reset_beat = NONE;
      reset_stream = STREAM_LLR;
      reset_apb = 1'b0;
      reset_drain = 1'b0;
      dec_section_end = num_dec_blocks;
      enc_section_end = num_enc_blocks;
    end
  endfunction

  function automatic string stream_name(int unsigned stream);
    case (stream)
      STREAM_LLR: return "llr input";
      STREAM_DEC_OUT: return "decoded output";
      STREAM_ENC_IN: return "encoder input";
      STREAM_RET: return "return output";
      STREAM_HINT: return "hint input";
      default: return "encoder output";
    endcase
  endfunction

  // resets and llr framing cases that the vectors hold
  task automatic show_events();
    int unsigned framing;
    string what;
    for (int unsigned r = 0; r < num_resets; r++) begin
      $display("%s: reset %0d after %s beat %0d, then decoder block %0d and encoder block %0d%s%s%s",
               test_name, r + 1, stream_name(32'(reset_table[r][RESET_STREAM+:8])),
               reset_table[r][31:0], reset_table[r][RESET_DEC_FIRST+:32],
               reset_table[r][RESET_ENC_FIRST+:32],
               reset_table[r][RESET_TAIL] ? ", cut blocks offered on" : "",
               reset_table[r][RESET_APB] ? ", during an apb access" : "",
               reset_table[r][RESET_DRAIN] ? ", once the outputs have drained" : "");
      $display("%s: reset %0d with the hint input at beat %0d", test_name, r + 1,
               reset_table[r][RESET_HINT_LIMIT+:32]);
    end
    framing = 0;
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (!dec_out[status_start(b)][22]) continue;
      if (dec_flags[b][FLAG_EARLY_TLAST]) what = "early tlast";
      else if (dec_flags[b][FLAG_CUT_BY_TUSER]) what = "start marker inside the block";
      else if (dec_flags[b][FLAG_LONG]) what = "tlast late or missing, surplus beats";
      else what = "tlast missing";
      $display("%s: framing error in decoder block %0d (tag %h), %s", test_name, b,
               dec_desc[b][63:48], what);
      framing++;
    end
    $display("%s: %0d resets and %0d llr framing errors drawn", test_name, num_resets, framing);
    framing = 0;
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      logic [31:0] flags;
      flags = hint_flags(b);
      if (!flags[HINT_ENABLED]) continue;
      framing++;
      if (flags[HINT_MISMATCH]) what = "header of another tag";
      else if (flags[HINT_COUNT_HIGH]) what = "record count above 8";
      else if (flags[HINT_EARLY_TLAST]) what = "early tlast";
      else if (flags[HINT_MISSING_TLAST]) what = "tlast missing";
      else if (flags[HINT_CUT]) what = "cut by a header";
      else if (hint_end(b) == NONE) what = "lost before its list is taken";
      else continue;
      $display("%s: hint list of decoder block %0d (tag %h), %s", test_name, b, dec_desc[b][63:48],
               what);
    end
    $display("%s: %0d decoder blocks with hints, %0d hint beats", test_name, framing, num_hint);
  endtask

  // vector files
  initial begin
    if (!$value$plusargs("case=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("vectors=%s", vector_folder)) vector_folder = "build/vectors/top";
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    if (!$value$plusargs("engine_check=%d", engine_check)) engine_check = 1;
    case_folder = {vector_folder, "/", test_name};
    for (int unsigned i = 0; i < PLAN_WORDS; i++) plan[i] = 'x;
    $readmemh({case_folder, "/plan.hex"}, plan);
    if ($isunknown(plan[PLAN_WORDS-1])) fail_now({"cannot read ", case_folder, "/plan.hex"});
    num_llr = plan[PLAN_NUM_LLR];
    num_dec_blocks = plan[PLAN_NUM_DEC_BLOCKS];
    num_out = plan[PLAN_NUM_OUT];
    num_engine = plan[PLAN_NUM_ENGINE];
    num_enc_blocks = plan[PLAN_NUM_ENC_BLOCKS];
    num_enc_in = plan[PLAN_NUM_ENC_IN];
    num_enc_out = plan[PLAN_NUM_ENC_OUT];
    loop_mode = plan[PLAN_LOOP][0];
    num_resets = plan[PLAN_NUM_RESETS];
    watchdog_cycles = plan[PLAN_WATCHDOG];
    llr_valid_percent = plan[PLAN_LLR_VALID];
    dec_ready_percent = plan[PLAN_DEC_READY];
    enc_valid_percent = plan[PLAN_ENC_VALID];
    enc_ready_percent = plan[PLAN_ENC_READY];
    irq_enable_setting = plan[PLAN_IRQ_ENABLE][IRQ_W-1:0];
    shadow_races = plan[PLAN_SHADOW_RACES];
    power_blocks = plan[PLAN_POWER_BLOCKS];
    enable_reads = plan[PLAN_ENABLE_READS];
    num_refused = plan[PLAN_REFUSED_PUSHES];
    num_rate_groups = plan[PLAN_RATE_GROUPS];
    num_ret = plan[PLAN_NUM_RET];
    ret_ready_percent = plan[PLAN_RET_READY];
    ret_hold_frame = plan[PLAN_RET_HOLD_FRAME];
    ret_hold_cycles = plan[PLAN_RET_HOLD_CYCLES];
    dec_holds = plan[PLAN_DEC_HOLDS];
    num_hint = plan[PLAN_NUM_HINT];
    hint_valid_percent = plan[PLAN_HINT_VALID];
    num_hint_pairs = plan[PLAN_HINT_PAIRS];
    if (num_llr > MAX_LLR || num_dec_blocks > MAX_BLOCKS || num_out > MAX_OUT ||
        num_engine > MAX_ENGINE || num_enc_blocks > MAX_BLOCKS || num_enc_in > MAX_ENC ||
        num_enc_out > MAX_ENC || plan[PLAN_NUM_NOISE] > MAX_NOISE || num_resets > MAX_RESETS ||
        num_refused > MAX_REFUSED || num_rate_groups > MAX_RATE_GROUPS || num_ret > MAX_RET ||
        num_hint > MAX_HINT || num_hint_pairs > MAX_HINT_PAIRS) begin
      fail_now("vectors exceed the testbench arrays");
    end
    if (num_dec_blocks == 0 && num_enc_blocks == 0) fail_now("vectors hold no block");
    $readmemh({case_folder, "/llr_in.hex"}, llr_in);
    $readmemh({case_folder, "/dec_desc.hex"}, dec_desc);
    $readmemh({case_folder, "/dec_block.hex"}, dec_block);
    $readmemh({case_folder, "/dec_flags.hex"}, dec_flags);
    $readmemh({case_folder, "/dec_out.hex"}, dec_out);
    $readmemh({case_folder, "/engine.hex"}, engine_expect);
    $readmemh({case_folder, "/enc_desc.hex"}, enc_desc);
    $readmemh({case_folder, "/enc_block.hex"}, enc_block);
    $readmemh({case_folder, "/enc_in.hex"}, enc_in);
    $readmemh({case_folder, "/enc_out.hex"}, enc_out);
    $readmemh({case_folder, "/noise.hex"}, noise);
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) ret_block[b] = 'x;
    $readmemh({case_folder, "/ret_block.hex"}, ret_block);
    $readmemh({case_folder, "/ret_out.hex"}, ret_out);
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) dec_hold_table[b] = 'x;
    $readmemh({case_folder, "/dec_hold.hex"}, dec_hold_table);
    for (int unsigned r = 0; r < MAX_RESETS; r++) reset_table[r] = 'x;
    $readmemh({case_folder, "/reset.hex"}, reset_table);
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) hint_table[b] = 'x;
    $readmemh({case_folder, "/hint_block.hex"}, hint_table);
    for (int unsigned p = 0; p < MAX_HINT_PAIRS; p++) hint_pairs[p] = 'x;
    $readmemh({case_folder, "/hint_pair.hex"}, hint_pairs);
    for (int unsigned r = 0; r < MAX_REFUSED; r++) refused_rows[r] = 'x;
    for (int unsigned r = 0; r < MAX_RATE_GROUPS; r++) rate_rows[r] = 'x;
    $readmemh({case_folder, "/refused.hex"}, refused_rows);
    $readmemh({case_folder, "/rate.hex"}, rate_rows);
    read_stress();
    if (num_dec_blocks != 0 && $isunknown(dec_block[num_dec_blocks-1])) begin
      fail_now("decoder block table incomplete");
    end
    if (num_dec_blocks != 0 && $isunknown(dec_flags[num_dec_blocks-1])) begin
      fail_now("decoder block flags incomplete");
    end
    if (num_enc_blocks != 0 && $isunknown(enc_block[num_enc_blocks-1])) begin
      fail_now("encoder block table incomplete");
    end
    if (num_out != 0 && $isunknown(dec_out[num_out-1]))
      fail_now("decoded output vectors incomplete");
    if (num_engine != 0 && $isunknown(engine_expect[num_engine-1]))
      fail_now("engine vectors incomplete");
    if (num_enc_out != 0 && $isunknown(enc_out[num_enc_out-1]))
      fail_now("encoder vectors incomplete");
    if (num_resets != 0 && $isunknown(reset_table[num_resets-1]))
      fail_now("reset table incomplete");
    if (num_refused != 0 && $isunknown(refused_rows[num_refused-1]))
      fail_now("refused push table incomplete");
    if (num_rate_groups != 0 && $isunknown(rate_rows[num_rate_groups-1]))
      fail_now("rate table incomplete");
    if (num_dec_blocks != 0 && $isunknown(ret_block[num_dec_blocks-1]))
      fail_now("return frame table incomplete");
    if (num_ret != 0 && $isunknown(ret_out[num_ret-1])) fail_now("return vectors incomplete");
    if (num_dec_blocks != 0 && $isunknown(dec_hold_table[num_dec_blocks-1]))
      fail_now("decoded output hold table incomplete");
    if (num_dec_blocks != 0 && $isunknown(hint_table[num_dec_blocks-1]))
      fail_now("hint block table incomplete");
    if (num_hint_pairs != 0 && $isunknown(hint_pairs[num_hint_pairs-1]))
      fail_now("hint timing pairs incomplete");
    llr_available = loop_mode ? 0 : num_llr;
    if (plan[PLAN_RET_LOOP][0]) llr_available = next_loop_gate(0);
    ret_frame_block = next_frame_block(0);
    llr_enabled   = !plan[PLAN_REGISTER_CHECKS][0] && num_refused == 0;
    enc_enabled   = !plan[PLAN_REGISTER_CHECKS][0] && num_refused == 0;
    $display("%s: %0d decoder blocks, %0d output beats, %0d engine beats, %0d encoder blocks, %0d return beats",
             test_name, num_dec_blocks, num_out, num_engine, num_enc_blocks, num_ret);
    find_reset_markers();
    pending_reset();
    show_events();
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ports closed in reset and for two edges after its release
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!tb_rst_n) release_edges <= 0;
    else if (release_edges < 2) release_edges <= release_edges + 1;
  end

  assign ports_closed = !tb_rst_n || release_edges < 2;
  assign tb_rst_n = rst_n && started;

  // reset trigger at a beat of the stream named by the reset table
  logic reset_reached;
  logic reset_trigger;

  always_comb begin
    reset_reached = 1'b0;
    if (tb_rst_n && reset_beat != NONE && !reset_request) begin
      case (reset_stream)
        STREAM_LLR: reset_reached = s_llr_tvalid && s_llr_tready && llr_pointer >= reset_beat;
        STREAM_DEC_OUT: reset_reached = m_dec_tvalid && m_dec_tready && out_pointer >= reset_beat;
        STREAM_ENC_IN: reset_reached = s_enc_tvalid && s_enc_tready && enc_in_pointer >= reset_beat;
        STREAM_RET: reset_reached = m_ret_tvalid && m_ret_tready && ret_pointer >= reset_beat;
        STREAM_HINT: reset_reached = s_hint_tvalid && s_hint_tready && hint_pointer >= reset_beat;
        default: reset_reached = m_enc_tvalid && m_enc_tready && enc_out_pointer >= reset_beat;
      endcase
    end
  end

  // a trigger beat that transfers while a round of refused pushes holds the
  // sources is kept, and the reset follows once the round has ended
  assign reset_trigger = tb_rst_n && reset_beat != NONE && !reset_request &&
      (reset_reached || reset_late) && !source_hold;

  always @(posedge clk) begin
    if (reset_trigger) reset_request <= 1'b1;
    else if (reset_reached) reset_late <= 1'b1;
  end

  // The sinks hold tready low from the trigger to the reset, unless the reset
  // waits for the outputs to drain.
  logic sink_hold;
  assign sink_hold = (reset_request || reset_trigger) && !reset_drain;

  // reset with a falling edge after time zero, then once for every row of the reset table
  initial begin
    int unsigned waited;
    rst_n   = 1'b1;
    started = 1'b0;
    #1 rst_n = 1'b0;

    // a synchronized reset that starts low never falls, so flops reset by it
    // only take the reset at the first edge and the checks begin after it
    @(posedge clk);
    started <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (reset_index < num_resets) begin
      wait (reset_request);
      // polled at every edge, because a wait on function results is not
      // woken again in every simulator
      if (reset_drain) begin
        while (!(out_pointer >= dec_out_limit(dec_section_end) &&
                 ret_pointer >= ret_start(dec_section_end) &&
                 enc_out_pointer >= (enc_section_end < num_enc_blocks ?
                     enc_out_start(enc_section_end) : num_enc_out)))
          @(posedge clk);
        @(posedge clk);
      end

      // asserted between edges, as an asynchronous reset can be, at the middle
      // of a cycle with an apb access where the table asks for one
      if (reset_apb) begin
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
        end while (!psel && waited < RESET_APB_WAIT);
      end else begin
        #2;
      end
      reset_mid = {
        hint_records_left != 0,
        ret_in_block,
        enc_out_in_block,
        enc_in_in_block,
        dec_out_in_block,
        llr_in_block
      };
      $display("%s: reset %0d of %0d at cycle %0d, %s beat %0d, %0d hint beats taken%s", test_name,
               reset_index + 1, num_resets, cycle, stream_name(reset_stream), reset_beat, hint_pointer,
               psel ? ", apb access cut" : "");
      if (hint_pointer != hint_limit) begin
        $display("error: reset with %0d hint beats taken, the model resets at %0d", hint_pointer,
                 hint_limit);
        hint_errors++;
      end

      // blocks and beats after the reset, then the next trigger
      first_after_reset = reset_table[reset_index][RESET_DEC_FIRST+:32];
      enc_first_after_reset = reset_table[reset_index][RESET_ENC_FIRST+:32];
      reset_tail = reset_table[reset_index][RESET_TAIL];
      reset_marker = reset_markers[reset_index];
      enc_post_in = enc_first_after_reset < num_enc_blocks ? enc_in_start(enc_first_after_reset) :
          num_enc_in;
      enc_post_out = enc_first_after_reset < num_enc_blocks ? enc_out_start(enc_first_after_reset) :
          num_enc_out;
      reset_index++;
      pending_reset();

      rst_n = 1'b0;
      reset_taken = 1'b1;
      resets_done++;
      reset_request = 1'b0;
      reset_late = 1'b0;
      reset_sampled = 1'b0;
      dec_jumped = 1'b0;
      engine_jumped = 1'b0;
      enc_jumped = 1'b0;
      ret_jumped = 1'b0;
      llr_reset_seen = 1'b0;
      enc_reset_seen = 1'b0;
      repeat (6) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // block positions of every stream
  always @(posedge clk) begin
    if (!tb_rst_n) begin
      llr_in_block <= 1'b0;
      dec_out_in_block <= 1'b0;
      enc_in_in_block <= 1'b0;
      enc_out_in_block <= 1'b0;
      ret_in_block <= 1'b0;
    end else begin
      if (s_llr_tvalid && s_llr_tready) begin
        llr_in_block <= !s_llr_tlast && !llr_in[llr_pointer][128+KIND_END] &&
            (s_llr_tuser || llr_in_block);
      end
      if (m_dec_tvalid && m_dec_tready) dec_out_in_block <= !m_dec_tlast;
      if (s_enc_tvalid && s_enc_tready) begin
        enc_in_in_block <= !s_enc_tlast && (s_enc_tuser || enc_in_in_block);
      end
      if (m_enc_tvalid && m_enc_tready) enc_out_in_block <= !m_enc_tlast;
      if (m_ret_tvalid && m_ret_tready) ret_in_block <= !m_ret_tlast;
    end
    if (reset_taken) reset_sampled <= 1'b1;
  end

  // apb driver, which gives up an access that a reset cuts
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    int unsigned waited;
    int unsigned taken_at_start;

    taken_at_start = resets_done;
    apb_aborted = 1'b0;
    read_data = '0;
    error = 1'b0;

    // no access starts while rst_n is low, so a sequence cut by a reset ends there
    if (rst_n !== 1'b1) begin
      psel <= 1'b0;
      penable <= 1'b0;
      apb_aborted = 1'b1;
      return;
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      if (resets_done != taken_at_start) begin
        psel <= 1'b0;
        penable <= 1'b0;
        apb_aborted = 1'b1;
        return;
      end
      @(posedge clk);
      waited++;
    end while (!pready && waited < 1000);
    if (resets_done != taken_at_start) begin
      psel <= 1'b0;
      penable <= 1'b0;
      apb_aborted = 1'b1;
      return;
    end
    if (!pready) fail_now($sformatf("pready missing for address %h", address));

    // values before this edge's updates, which the register read must match
    read_dec_done = dec_done_register;
    read_enc_done = enc_done_register;
    read_dec_level = dec_level_register - 32'(dec_late_take);
    read_enc_level = enc_level_register;
    read_irq_status = irq_status_model;
    read_error = error_model;
    read_ret_done = ret_done_register;
    read_data = prdata;
    error = pslverr;

    // psel drops only when the bus goes idle, because a second nonblocking
    // write of psel in the same time step is lost in one of the simulators
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] ignored;
    logic error;
    apb_access(1'b1, address, data, ignored, error);
    if (!apb_aborted && error !== 1'b0) begin
      $display("error: pslverr on write of %h to %h", data, address);
      apb_errors++;
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, '0, data, error);
    if (!apb_aborted && error !== 1'b0) begin
      $display("error: pslverr on read of %h", address);
      apb_errors++;
    end
  endtask

  task automatic apb_check(input logic [11:0] address, input logic [31:0] expected,
                           input string what);
    logic [31:0] data;
    apb_read(address, data);
    if (apb_aborted) return;
    apb_checks++;
    if (data !== expected) begin
      $display("error: %s (%h) read %h, expected %h", what, address, data, expected);
      apb_errors++;
    end
  endtask

  task automatic push_decoder_words(input logic [159:0] words);
    for (int unsigned w = 0; w < 5; w++) begin
      apb_write(ADDR_DEC_DESC0 + 12'(4 * w), words[32*w+:32]);
      if (apb_aborted) return;
    end
    apb_write(ADDR_DEC_PUSH, '0);
  endtask

  task automatic push_encoder_words(input logic [63:0] words);
    apb_write(ADDR_ENC_DESC0, words[31:0]);
    if (apb_aborted) return;
    apb_write(ADDR_ENC_DESC0 + 12'h4, words[63:32]);
    if (apb_aborted) return;
    apb_write(ADDR_ENC_PUSH, '0);
  endtask

  task automatic push_decoder(int unsigned block);
    push_decoder_words(dec_desc[block]);
  endtask

  task automatic push_encoder(int unsigned block);
    push_encoder_words(enc_desc[block]);
  endtask

  // last status record against the status beats of the last block that the
  // registers held when LAST_STATUS0 was read, or zero before the first block
  task automatic check_record(input string what, output int unsigned done);
    logic [31:0] data;
    logic [63:0] beat;
    int unsigned block;
    done  = 0;
    block = 0;
    for (int unsigned w = 0; w < LAST_STATUS_WORDS; w++) begin
      apb_read(ADDR_LAST_STATUS + 12'(4 * w), data);
      if (apb_aborted) return;
      if (w == 0) begin
        done  = read_dec_done;
        block = (reset_taken ? first_after_reset : 0) + done - 1;
      end
      if (w == 5 && race_armed) race_release <= 1'b1;
      beat = done == 0 ? '0 : dec_out[status_start(block)+w/2][63:0];
      apb_checks++;
      if (data !== beat[32*(w%2)+:32]) begin
        $display("error: %sLAST_STATUS%0d of tag %h read %h, expected %h", what, w,
                 done == 0 ? 16'h0 : dec_desc[block][63:48], data, beat[32*(w%2)+:32]);
        apb_errors++;
      end
    end
  endtask

  task automatic check_last_status();
    int unsigned done;
    check_record("", done);
    if (!apb_aborted) status_checked = done;
  endtask

  // The last status beat of the next block is held. In the first race it
  // transfers at the edge before that of the LAST_STATUS0 read, so that the
  // record is replaced at the transfer edge of the read, and in the second
  // during the later reads.
  task automatic shadow_race();
    int unsigned done;
    int unsigned waited;
    done = dec_blocks_done;
    if (races_done == 0) begin
      race_release <= 1'b1;
      psel <= 1'b0;

      // the read starts at the falling edge, where tready for the next edge is known
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!(m_dec_tvalid && m_dec_tready) && waited < 100);
      if (!(m_dec_tvalid && m_dec_tready)) begin
        $display("error: shadow race: the held beat was not taken");
        apb_errors++;
      end
    end else begin
      @(posedge clk);
    end
    check_record("shadow race: ", done);
    waited = 0;
    while (dec_blocks_done == done && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (dec_blocks_done == done) begin
      $display("error: shadow race: the held block did not complete");
      apb_errors++;
    end else begin
      races_reached++;
    end
    race_armed = 1'b0;
    race_release <= 1'b0;
    races_done++;
  endtask

  // refused pushes at the top level, with the streams still held back
  task automatic expect_error(input logic [4:0] bits, input string what);
    logic [31:0] data;
    apb_read(ADDR_ERROR, data);
    apb_checks++;
    if (data !== {27'd0, bits}) begin
      $display("error: ERROR after %s read %h, expected %h", what, data, bits);
      apb_errors++;
    end
    if (data[ERROR_DEC_FULL]) dec_full_refusals++;
    if (data[ERROR_ENC_FULL]) enc_full_refusals++;
    if (data[ERROR_DEC_INVALID] || data[ERROR_ENC_INVALID]) invalid_refusals++;
    check_now(ADDR_IRQ_STATUS, {"IRQ_STATUS after ", what});
    apb_write(ADDR_ERROR, 32'h1f);
    apb_write(ADDR_IRQ_STATUS, 32'(1 << IRQ_ERROR));
    apb_check(ADDR_ERROR, '0, {"ERROR cleared after ", what});
  endtask

  task automatic refused_decoder_push(input logic [159:0] words, input logic [4:0] bits,
                                      input logic [31:0] level, input string what);
    push_decoder_words(words);

    // set and cleared with nonblocking writes so that the push edge sees a settled value
    apb_check(ADDR_QUEUE_LEVEL, level, {"QUEUE_LEVEL after ", what});
    expected_refusal <= '0;
    expect_error(bits, what);
  endtask

  task automatic refused_encoder_push(input logic [63:0] words, input logic [4:0] bits,
                                      input logic [31:0] level, input string what);
    push_encoder_words(words);

    // set and cleared with nonblocking writes so that the push edge sees a settled value
    apb_check(ADDR_QUEUE_LEVEL, level, {"QUEUE_LEVEL after ", what});
    expected_refusal <= '0;
    expect_error(bits, what);
  endtask

  // descriptors with one invalid field, nine decoder and four encoder variants
  function automatic logic [159:0] invalid_decoder_words(logic [159:0] words, int unsigned variant);
    case (variant)
      0: words[1:0] = 2'd3;
      1: words[3:2] = 2'd3;
      2: words[10:8] = 3'd2;
      3: {words[14:12], words[10:8]} = {3'd3, 3'd6};
      4: {words[14:12], words[10:8]} = {3'd2, 3'd4};
      5: {words[14:12], words[10:8]} = {3'd4, 3'd3};
      6: words[7:4] = 4'd9;
      7: words[32+:8] = 8'd2;
      default: {words[18], words[14:12]} = {1'b0, 3'd6};
    endcase
    return words;
  endfunction

  function automatic logic [63:0] invalid_encoder_words(logic [63:0] words, int unsigned variant);
    case (variant)
      0: words[1:0] = 2'd3;
      1: words[3:2] = 2'd3;
      2: words[32+:8] = 8'd6;
      default: words[32+:8] = 8'd0;
    endcase
    return words;
  endfunction

  task automatic register_checks();
    logic [159:0] words;
    logic [ 63:0] encoder_words;
    logic [  4:0] invalid;
    logic [  4:0] full;
    apb_write(ADDR_DEC_DESC0 + 12'h8, 32'h0015_0123);
    apb_check(ADDR_DEC_DESC0 + 12'h8, 32'h0015_0123, "DEC_DESC2 read back");

    // every invalid decoder field, queue empty
    invalid = 5'(1 << ERROR_DEC_INVALID);
    for (int unsigned variant = 0; variant < 9; variant++) begin
      words = invalid_decoder_words(dec_desc[0], variant);
      expected_refusal <= invalid;
      refused_decoder_push(words, invalid, '0, $sformatf("invalid decoder push %0d", variant));
    end

    // a full decoder queue, then a full queue and an invalid field at once
    for (int unsigned b = 0; b < QUEUE_DEPTH; b++) begin
      push_decoder(b);
      dec_pushed++;
    end
    apb_check(ADDR_QUEUE_LEVEL, 32'(QUEUE_DEPTH), "QUEUE_LEVEL with a full decoder queue");
    full = 5'(1 << ERROR_DEC_FULL);
    expected_refusal <= full;
    refused_decoder_push(dec_desc[QUEUE_DEPTH], full, 32'(QUEUE_DEPTH),
                         "push to a full decoder queue");
    words = dec_desc[QUEUE_DEPTH];
    words[32+:8] = 8'd4;
    expected_refusal <= full | invalid;
    refused_decoder_push(words, full | invalid, 32'(QUEUE_DEPTH), "invalid push to a full queue");

    // the encoder queue
    invalid = 5'(1 << ERROR_ENC_INVALID);
    for (int unsigned variant = 0; variant < 4; variant++) begin
      encoder_words = invalid_encoder_words(enc_desc[0], variant);
      expected_refusal <= invalid;
      refused_encoder_push(encoder_words, invalid, 32'(QUEUE_DEPTH), $sformatf(
                           "invalid encoder push %0d", variant));
    end
    for (int unsigned b = 0; b < QUEUE_DEPTH; b++) begin
      push_encoder(b);
      enc_pushed++;
    end
    full = 5'(1 << ERROR_ENC_FULL);
    expected_refusal <= full;
    refused_encoder_push(enc_desc[QUEUE_DEPTH], full, 32'(QUEUE_DEPTH * 257),
                         "push to a full encoder queue");
    llr_enabled = 1'b1;
    enc_enabled = 1'b1;
  endtask

  // pushes refused for their shortening or stride, each on empty queues
  task automatic short_refusals();
    for (int unsigned r = 0; r < num_refused; r++) begin
      logic [4:0] bits;
      string what;
      bits = refused_rows[r][REFUSED_ERROR+:5];
      expected_refusal <= bits;
      if (refused_rows[r][REFUSED_KIND+:4] == 0) begin
        what = $sformatf("refused decoder push %0d, DEC_DESC0 %h DEC_DESC1 %h", r,
                         refused_rows[r][31:0], refused_rows[r][63:32]);
        refused_decoder_push(refused_rows[r][159:0], bits, '0, what);
      end else begin
        what = $sformatf("refused encoder push %0d, ENC_DESC0 %h ENC_DESC1 %h", r,
                         refused_rows[r][191:160], refused_rows[r][223:192]);
        refused_encoder_push(refused_rows[r][223:160], bits, '0, what);
      end
      if (refused_rows[r][REFUSED_REASON+REASON_SHORTENING]) shortening_refusals++;
      if (refused_rows[r][REFUSED_REASON+REASON_STRIDE]) stride_refusals++;
    end
    llr_enabled = 1'b1;
    enc_enabled = 1'b1;
  endtask

  // llr source, fed from the vectors or from the read channel model
  logic [135:0] llr_beat;
  assign llr_beat = llr_in[llr_pointer];

  always @(posedge clk) begin
    if (!tb_rst_n && !reset_taken) begin
      s_llr_tvalid <= started && llr_enabled && llr_pointer < llr_available &&
          llr_beat[135:128] != KIND_RESET;
    end else if (!tb_rst_n) begin
      if (!llr_reset_seen) begin
        llr_reset_seen <= 1'b1;

        // the tail of a cut block stays on offer through the reset
        if (reset_tail && llr_pointer < reset_marker && !llr_beat[128+KIND_USER]) begin
          llr_drop_tail <= 1'b1;
          s_llr_tvalid  <= 1'b1;
        end else begin
          llr_drop_tail <= 1'b0;
          llr_pointer <= reset_marker + 1;
          s_llr_tvalid  <= reset_marker + 1 < llr_available &&
              llr_in[reset_marker+1][135:128] != KIND_RESET;
        end
      end
    end else begin
      if (!(s_llr_tvalid && !s_llr_tready)) begin
        int unsigned next;
        next = (s_llr_tvalid && s_llr_tready) ? llr_pointer + 1 : llr_pointer;
        if (llr_drop_tail &&
            (llr_in[next][135:128] == KIND_RESET || llr_in[next][128+KIND_USER])) begin
          next = reset_marker + 1;
          llr_drop_tail <= 1'b0;
        end
        llr_pointer <= next;
        if (llr_enabled && next < llr_available && llr_in[next][135:128] != KIND_RESET &&
            !(source_hold && llr_in[next][128+KIND_USER])) begin
          s_llr_tvalid <= reset_trigger || $urandom_range(99) < llr_valid_percent;
        end else begin
          s_llr_tvalid <= 1'b0;
        end
      end
    end
  end

  assign s_llr_tdata = llr_beat[127:0];
  assign s_llr_tuser = llr_beat[128+KIND_USER];
  assign s_llr_tlast = llr_beat[128+KIND_LAST];

  // servo hint source, which stops before the limit of the next reset
  assign hint_limit = reset_index < num_resets ?
      int'(reset_table[reset_index][RESET_HINT_LIMIT+:32]) : num_hint;

  tb_hint_source #(
      .MAX_HINT(MAX_HINT)
  ) u_hint_source (
      .clk(clk),
      .started(started),
      .tb_rst_n(tb_rst_n),
      .enabled(llr_enabled),
      .num_hint(num_hint),
      .limit(hint_limit),
      .valid_percent(hint_valid_percent),
      .s_hint_tready(s_hint_tready),
      .s_hint_tvalid(s_hint_tvalid),
      .s_hint_tdata(s_hint_tdata),
      .s_hint_tuser(s_hint_tuser),
      .s_hint_tlast(s_hint_tlast),
      .pointer(hint_pointer),
      .marks(hint_marks),
      .holding(hint_holding),
      .hold_length(hint_hold_length)
  );


  // decoded output sink
  always @(posedge clk) begin
    block_done_pulse <= 1'b0;
    if (!tb_rst_n) begin
      m_dec_tready <= 1'b0;
      if (reset_taken && !dec_jumped) begin
        dec_jumped <= 1'b1;
        out_pointer <= out_start(first_after_reset);
        out_block <= first_after_reset;
        dec_blocks_done <= 0;
      end
    end else begin
      int unsigned next;
      int unsigned next_block;
      logic hold;
      next = (m_dec_tvalid && m_dec_tready) ? out_pointer + 1 : out_pointer;
      next_block = (m_dec_tvalid && m_dec_tready && m_dec_tlast) ? out_block + 1 : out_block;
      hold = race_armed && !race_release && next < num_out && dec_out[next][66];
      m_dec_tready <= !sink_hold && !hold && !dec_held(next_block) && (dec_steady(next_block) ||
          $urandom_range(99) < dec_ready_percent);
      if (m_dec_tvalid && m_dec_tready) begin
        out_checks <= out_checks + 1;
        if (out_pointer >= num_out) begin
          $display("error: decoded beat %h user %b last %b after the last expected beat",
                   m_dec_tdata, m_dec_tuser, m_dec_tlast);
          out_errors <= out_errors + 1;
        end else if (m_dec_tdata !== dec_out[out_pointer][63:0] ||
                     {m_dec_tlast, m_dec_tuser} !== dec_out[out_pointer][66:64]) begin
          $display(
              "error: tag %h decoded beat %0d: data %h user %b last %b, expected %h user %b last %b",
              dec_desc[out_block][63:48], out_pointer - out_start(out_block), m_dec_tdata,
              m_dec_tuser, m_dec_tlast, dec_out[out_pointer][63:0], dec_out[out_pointer][65:64],
              dec_out[out_pointer][66]);
          out_errors <= out_errors + 1;
        end
        if (m_dec_tuser[0] && out_block < MAX_BLOCKS) first_beat_cycle[out_block] <= cycle;

        // block enable count from status beat 2
        if (out_block < num_dec_blocks && out_pointer == status_start(out_block) + 2) begin
          if (out_block < power_blocks)
            power_enable_rtl <= power_enable_rtl + 64'(m_dec_tdata[31:0]);
          else baseline_enable_rtl <= baseline_enable_rtl + 64'(m_dec_tdata[31:0]);
        end
        if (m_dec_tlast) begin
          dec_blocks_done <= dec_blocks_done + 1;
          out_block <= out_block + 1;
          block_done_pulse <= 1'b1;
          block_done_flags <= out_block < num_dec_blocks ? dec_flags[out_block] : '0;
          block_done_hints <= hint_flags(out_block);
        end
        out_pointer <= out_pointer + 1;
      end
    end
  end

  // return output sink
  function automatic int unsigned frame_line_length(int unsigned block);
    return line_n(code_e'(dec_desc[block][1:0]), short_t'(dec_desc[block][24:20]));
  endfunction

  // The read channel's next round of a block, lane by lane: the channel value
  // as the formatter takes it plus the returned value, saturated, with the
  // erasure bit and the lanes past the end of a line zero.
  function automatic logic [RET_W-1:0] next_round_beat(logic [RET_W-1:0] channel,
                                                       logic [RET_W-1:0] returned,
                                                       int unsigned beat, int unsigned length);
    logic [RET_W-1:0] formed;
    int unsigned per_line;
    per_line = (length + 15) / 16;
    formed = '0;
    for (int unsigned lane = 0; lane < 16; lane++) begin
      int value;
      if (16 * (beat % per_line) + lane >= length) continue;
      value = channel[8*lane+7] ? 0 : int'($signed(channel[8*lane+:7]));
      if (value > LLR_MAX) value = LLR_MAX;
      if (value < -LLR_MAX) value = -LLR_MAX;
      value += int'($signed(returned[8*lane+:7]));
      if (value > LLR_MAX) value = LLR_MAX;
      if (value < -LLR_MAX) value = -LLR_MAX;
      formed[8*lane+:8] = {1'b0, 7'(value)};
    end
    return formed;
  endfunction

  always @(posedge clk) begin
    ret_done_pulse <= 1'b0;
    if (!tb_rst_n) begin
      // ready through a reset, so that the port sees tready in the first cycle after it
      m_ret_tready <= reset_taken;
      if (reset_taken && !ret_jumped) begin
        ret_jumped <= 1'b1;
        ret_pointer <= ret_start(first_after_reset);
        ret_frame_block <= next_frame_block(first_after_reset);
        ret_frames_done <= 0;
      end
    end else begin
      m_ret_tready <= !sink_hold && !ret_hold_active && (dec_hold_waiting() || dec_steady(out_block) ||
          $urandom_range(99) < ret_ready_percent);
      if (m_ret_tvalid && m_ret_tready) begin
        ret_checks <= ret_checks + 1;
        if (ret_pointer >= num_ret || ret_frame_block >= num_dec_blocks) begin
          $display("error: return beat %h user %b last %b after the last expected beat", m_ret_tdata,
                   m_ret_tuser, m_ret_tlast);
          ret_errors <= ret_errors + 1;
        end else begin
          int unsigned beat;
          beat = ret_pointer - ret_start(ret_frame_block);
          if (m_ret_tdata !== ret_out[ret_pointer][RET_W-1:0] ||
              {m_ret_tlast, m_ret_tuser} !== ret_out[ret_pointer][RET_W+:2]) begin
            $display("error: tag %h return beat %0d of %0d: data %h user %b last %b, expected %h user %b last %b",
                     dec_desc[ret_frame_block][63:48], beat, ret_count(ret_frame_block),
                     m_ret_tdata, m_ret_tuser, m_ret_tlast, ret_out[ret_pointer][RET_W-1:0],
                     ret_out[ret_pointer][RET_W], ret_out[ret_pointer][RET_W+1]);
            ret_errors <= ret_errors + 1;
          end
          if (ret_frame_block >= section_start() + llr_blocks_started) begin
            $display("error: return beat of tag %h before the first llr beat of its block",
                     dec_desc[ret_frame_block][63:48]);
            ret_errors <= ret_errors + 1;
          end

          // the next round of the loop, formed from the frame as received
          if (ret_derived(ret_frame_block) != NONE) begin
            int unsigned target;
            logic [RET_W-1:0] formed;
            target = int'(ret_derived(ret_frame_block)) + beat;
            formed = next_round_beat(llr_in[ret_channel(ret_frame_block)+beat][RET_W-1:0],
                                     m_ret_tdata, beat, frame_line_length(ret_frame_block));
            loop_beats <= loop_beats + 1;
            if (formed !== llr_in[target][RET_W-1:0]) begin
              $display("error: tag %h next round beat %0d formed %h, the model has %h",
                       dec_desc[ret_frame_block][63:48], beat, formed, llr_in[target][RET_W-1:0]);
              loop_errors <= loop_errors + 1;
            end
            llr_in[target][RET_W-1:0] = formed;
            if (m_ret_tlast) llr_available <= next_loop_gate(ret_frame_block + 1);
          end
        end
        if (m_ret_tlast) begin
          ret_frames_done <= ret_frames_done + 1;
          ret_frame_block <= next_frame_block(ret_frame_block + 1);
          ret_done_pulse <= 1'b1;
          ret_last_cycle <= cycle;
        end
        ret_pointer <= ret_pointer + 1;
      end
    end
    ret_done_register <= ret_frames_done;
  end

  // A held return output must stop the decoder once the three buffers are
  // taken, so no block past the two behind the held one may start.
  always @(posedge clk) begin
    if (!tb_rst_n) begin
      ret_hold_active <= 1'b0;
      llr_stall_run   <= 0;
    end else begin
      llr_stall_run <= s_llr_tvalid && !s_llr_tready ? llr_stall_run + 1 : 0;
      if (!ret_hold_active && !ret_hold_done && ret_hold_frame != NONE && m_ret_tvalid &&
          ret_frames_done == ret_hold_frame) begin
        ret_hold_active <= 1'b1;
        ret_hold_left <= ret_hold_cycles;
        ret_hold_block <= ret_frame_block;
        $display("%s: return output held for %0d cycles from cycle %0d, frame of tag %h", test_name,
                 ret_hold_cycles, cycle, dec_desc[ret_frame_block][63:48]);
      end else if (ret_hold_active) begin
        if (s_llr_tvalid && s_llr_tready && s_llr_tuser &&
            section_start() + llr_blocks_started >= ret_hold_block + 3) begin
          $display("error: cycle %0d llr block %0d started while the frame of block %0d is held",
                   cycle, section_start() + llr_blocks_started, ret_hold_block);
          ret_errors <= ret_errors + 1;
        end
        if (ret_hold_left == 0) begin
          ret_hold_active <= 1'b0;
          ret_hold_done   <= 1'b1;
          $display("%s: llr input stalled for the last %0d cycles of the hold", test_name,
                   llr_stall_run);
          if (llr_stall_run < ret_hold_cycles / 2) begin
            $display("error: the decoder did not stall behind the held return output");
            ret_errors <= ret_errors + 1;
          end
        end else begin
          ret_hold_left <= ret_hold_left - 1;
        end
      end
    end
  end

  // A held decoded output must not hold back the frame of its block, and its
  // buffer stays taken, so no block past the two behind it may start.
  function automatic logic dec_hold_waiting();
    return dec_held(out_block);
  endfunction

  always @(posedge clk) begin
    if (!tb_rst_n || !dec_hold_waiting()) begin
      dec_hold_offered  <= 0;
      dec_hold_frame_at <= NONE;
    end else begin
      int unsigned block;
      logic frame_sent;
      block = out_block;
      frame_sent = ret_pointer >= ret_start(block) + ret_count(block);
      if (m_dec_tvalid) dec_hold_offered <= dec_hold_offered + 1;
      if (frame_sent && dec_hold_frame_at == NONE) dec_hold_frame_at <= dec_hold_offered;
      if (dec_hold_offered >= dec_hold_min(block) && frame_sent) begin
        dec_released[block] <= 1'b1;
        dec_holds_done <= dec_holds_done + 1;
        if (ret_count(block) == 0) begin
          $display("%s: decoded output of tag %h held for %0d cycles, no frame", test_name,
                   dec_desc[block][63:48], dec_hold_offered);
        end else begin
          $display("%s: decoded output of tag %h held for %0d cycles, its frame of %0d beats sent after %0d of them",
                   test_name, dec_desc[block][63:48], dec_hold_offered, ret_count(block),
                   dec_hold_frame_at == NONE ? dec_hold_offered : dec_hold_frame_at);
        end
      end else if (dec_hold_offered >= dec_hold_limit(block)) begin
        dec_released[block] <= 1'b1;
        dec_holds_done <= dec_holds_done + 1;
        $display("error: tag %h has %0d return beats up to the end of its frame still to come after %0d cycles with the decoded output held",
                 dec_desc[block][63:48], ret_start(block) + ret_count(block) - ret_pointer,
                 dec_hold_offered);
        ret_errors <= ret_errors + 1;
      end
      if (s_llr_tvalid && s_llr_tready && s_llr_tuser &&
          section_start() + llr_blocks_started >= block + 3) begin
        $display("error: cycle %0d llr block %0d started while the decoded output of block %0d is held",
                 cycle, section_start() + llr_blocks_started, block);
        ret_errors <= ret_errors + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (percent_period != 0 && cycle % percent_period == 0) begin
      ret_ready_percent <= $urandom_range(stress[STRESS_RET_HIGH], stress[STRESS_RET_LOW]);
      hint_valid_percent <= $urandom_range(stress[STRESS_HINT_HIGH], stress[STRESS_HINT_LOW]);
    end
  end

  // engine outputs in schedule order
  always @(posedge clk) begin
    if (!tb_rst_n && reset_taken && !engine_jumped) begin
      engine_jumped  <= 1'b1;
      engine_pointer <= engine_start(first_after_reset);
    end
    if (tb_rst_n && engine_check != 0 && u_dut.engine_out_valid != '0) begin
      logic [NUM_ENGINES-1:0] expected_valid;
      logic differs;
      engine_checks <= engine_checks + 1;
      expected_valid = engine_pointer < num_engine ?
          engine_expect[engine_pointer][ENGINE_MASK+:NUM_ENGINES] : '1;
      differs = 1'b0;
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        if (expected_valid[e] && u_dut.engine_out[e] !== engine_expect[engine_pointer][56*e+:56]) begin
          differs = 1'b1;
        end
      end
      if (u_dut.engine_out_valid !== expected_valid) begin
        $display("error: engine_out_valid %b, expected %b", u_dut.engine_out_valid,
                 expected_valid);
        engine_errors <= engine_errors + 1;
      end
      if (engine_pointer >= num_engine) begin
        $display("error: engine output beat after the last expected one");
        engine_errors <= engine_errors + 1;
      end else if (differs) begin
        int unsigned block;
        block = engine_block(engine_pointer);
        $display("error: tag %h engine beat %0d of %0d differs", dec_desc[block][63:48],
                 engine_pointer - engine_start(block), engine_count(block));
        for (int unsigned e = 0; e < NUM_ENGINES && engine_errors < DETAIL_ERRORS; e++) begin
          if (expected_valid[e] && u_dut.engine_out[e] !== engine_expect[engine_pointer][56*e+:56]) begin
            $display("  engine %0d: decision %b ext %h, expected decision %b ext %h", e,
                     u_dut.engine_out[e].decision, u_dut.engine_out[e].ext,
                     engine_expect[engine_pointer][56*e+48+:8],
                     engine_expect[engine_pointer][56*e+:48]);
          end
        end
        engine_errors <= engine_errors + 1;
      end
      engine_pointer <= engine_pointer + 1;
    end
  end

  // encoder source, which stops before the blocks meant for after the next reset
  logic [ENC_BEAT_W-1:0] enc_beat;
  int unsigned enc_limit;
  assign enc_beat = enc_in[enc_in_pointer];
  assign s_enc_tdata = enc_beat[63:0];
  assign s_enc_tuser = enc_beat[ENC_USER];
  assign s_enc_tlast = enc_beat[ENC_LAST];
  assign enc_limit = enc_section_end < num_enc_blocks ? enc_in_start(enc_section_end) : num_enc_in;

  always @(posedge clk) begin
    if (!tb_rst_n && reset_taken) begin
      if (!enc_reset_seen) begin
        enc_reset_seen <= 1'b1;
        if (enc_in_pointer < enc_post_in && !enc_beat[ENC_USER]) begin
          enc_drop_tail <= 1'b1;
          s_enc_tvalid  <= 1'b1;
        end else begin
          enc_drop_tail  <= 1'b0;
          enc_in_pointer <= enc_post_in;
          s_enc_tvalid   <= enc_post_in < enc_limit;
        end
      end
    end else if (tb_rst_n && !(s_enc_tvalid && !s_enc_tready)) begin
      int unsigned next;
      next = (s_enc_tvalid && s_enc_tready) ? enc_in_pointer + 1 : enc_in_pointer;
      if (enc_drop_tail && (next >= enc_post_in || enc_in[next][ENC_USER])) begin
        next = enc_post_in;
        enc_drop_tail <= 1'b0;
      end
      enc_in_pointer <= next;
      s_enc_tvalid <= enc_enabled && next < enc_limit && !(source_hold && enc_in[next][ENC_USER]) &&
          (reset_trigger || $urandom_range(
          99
      ) < enc_valid_percent);
    end
  end

  // encoder sink and read channel model
  int unsigned enc_line_beat;

  initial enc_line_beat = 0;

  function automatic int unsigned enc_out_index();
    return (reset_taken ? enc_first_after_reset : 0) + enc_blocks_done;
  endfunction

  function automatic int unsigned enc_line_length(int unsigned block);
    if (block >= num_enc_blocks) return AXIS_OUT_W;
    return line_n(code_e'(enc_desc[block][1:0]), short_t'(enc_desc[block][24:20]));
  endfunction

  function automatic logic [6:0] channel_value(logic bit_value, logic [7:0] sample);
    int value;
    value = (bit_value ? -int'(CHANNEL_SCALE) : int'(CHANNEL_SCALE)) + int'($signed(sample));
    if (value > LLR_MAX) value = LLR_MAX;
    if (value < -LLR_MAX) value = -LLR_MAX;
    return 7'(value);
  endfunction

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      m_enc_tready <= 1'b0;
      enc_line_beat <= 0;
      if (reset_taken && !enc_jumped) begin
        enc_jumped <= 1'b1;
        enc_out_pointer <= enc_post_out;
        enc_blocks_done <= 0;
      end
    end else begin
      m_enc_tready <= !sink_hold && ($urandom_range(99) < enc_ready_percent);
      if (m_enc_tvalid && m_enc_tready) begin
        enc_checks <= enc_checks + 1;
        if (enc_out_pointer >= num_enc_out) begin
          $display("error: encoder beat %h after the last expected beat", m_enc_tdata);
          enc_errors <= enc_errors + 1;
        end else if (m_enc_tdata !== enc_out[enc_out_pointer][63:0] ||
                     {m_enc_tlast, m_enc_tuser} !== enc_out[enc_out_pointer][65:64]) begin
          $display("error: encoder beat %0d: data %h user %b last %b, expected %h user %b last %b",
                   enc_out_pointer, m_enc_tdata, m_enc_tuser, m_enc_tlast,
                   enc_out[enc_out_pointer][63:0], enc_out[enc_out_pointer][64],
                   enc_out[enc_out_pointer][65]);
          enc_errors <= enc_errors + 1;
        end
        if (m_enc_tlast) enc_blocks_done <= enc_blocks_done + 1;
        enc_out_pointer <= enc_out_pointer + 1;
        if (loop_mode) begin
          int unsigned length;
          int unsigned base;
          int unsigned made;
          length = enc_line_length(enc_out_index());
          base = AXIS_OUT_W * enc_line_beat;
          made = 0;

          // Lanes past the end of the line get random values and erasure
          // flags, which the formatter must ignore.
          for (int unsigned quarter = 0; quarter < 4; quarter++) begin
            logic [135:0] beat;
            if (base + 16 * quarter >= length) continue;
            beat = '0;
            for (int unsigned lane = 0; lane < 16; lane++) begin
              int unsigned position;
              position = 16 * quarter + lane;
              if (base + position < length) begin
                beat[8*lane+:8] = {
                  1'b0, channel_value(m_enc_tdata[position], noise[noise_pointer+position])
                };
              end else begin
                beat[8*lane+:8] = 8'($urandom);
              end
            end
            beat[128+KIND_USER] = m_enc_tuser && quarter == 0;
            beat[128+KIND_LAST] = m_enc_tlast && base + 16 * (quarter + 1) >= length;
            llr_in[llr_available+made] = beat;
            made++;
          end
          llr_available <= llr_available + made;
          noise_pointer <= noise_pointer + AXIS_OUT_W;
          enc_line_beat <= base + AXIS_OUT_W >= length ? 0 : enc_line_beat + 1;
        end
      end
    end
  end

  // interrupt status, enable and error bits as the testbench expects them
  logic apb_write_done;
  logic refused_push;
  logic enc_framing_event;
  logic [4:0] error_set;
  logic dec_done_event;
  logic dec_fail_event;
  logic enc_done_event;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  assign apb_write_done = psel && penable && pready && pwrite;
  assign dec_done_event = m_dec_tvalid && m_dec_tready && m_dec_tlast;
  assign dec_fail_event = dec_done_event && out_block < num_dec_blocks && !dec_out[status_start(
      out_block
  )][20];
  assign enc_done_event = m_enc_tvalid && m_enc_tready && m_enc_tlast;
  assign enc_framing_event = tb_rst_n && s_enc_tvalid && s_enc_tready && enc_beat[ENC_EVENT];
  assign refused_push = apb_write_done && expected_refusal != '0 &&
      (paddr[11:2] == ADDR_DEC_PUSH[11:2] || paddr[11:2] == ADDR_ENC_PUSH[11:2]);

  // stream events are set one edge after their beat, a refused push at its own edge
  assign error_set = (refused_push ? expected_refusal : '0) |
      (framing_previous ? 5'(1 << ERROR_ENC_FRAMING) : '0);
  assign irq_set = {refused_push || framing_previous, block_done_previous};
  assign irq_clear = (apb_write_done && paddr[11:2] == ADDR_IRQ_STATUS[11:2]) ?
      pwdata[IRQ_W-1:0] : '0;
  assign irq_expected = |(irq_status_model & irq_enable_model);

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      irq_status_model <= '0;
      block_done_previous <= '0;
      framing_previous <= 1'b0;
      irq_enable_model <= '0;
      error_model <= '0;
    end else begin
      irq_status_model <= (irq_status_model & ~irq_clear) | irq_set;
      block_done_previous <= {enc_done_event, dec_fail_event, dec_done_event};
      framing_previous <= enc_framing_event;
      if (irq_clear != '0) irq_cleared <= 1'b1;
      if (apb_write_done && paddr[11:2] == ADDR_IRQ_ENABLE[11:2]) begin
        irq_enable_model <= pwdata[IRQ_W-1:0];
      end
      if (apb_write_done && paddr[11:2] == ADDR_ERROR[11:2]) begin
        error_model <= (error_model & ~pwdata[4:0]) | error_set;
      end else begin
        error_model <= error_model | error_set;
      end
    end
  end

  always @(posedge clk) begin
    if (enc_framing_event) begin
      framing_seen   <= framing_seen + 1;
      framing_settle <= ENC_FRAMING_SETTLE;
      if (framing_seen < MAX_BLOCKS) framing_tag_seen[framing_seen] <= enc_beat[ENC_EVENT_TAG+:16];
    end else if (framing_settle != 0) begin
      framing_settle <= framing_settle - 1;
    end
    if (tb_rst_n && u_dut.engine_out_valid != '0) last_engine_cycle <= cycle;
    if (!tb_rst_n) llr_blocks_started <= 0;
    else if (s_llr_tvalid && s_llr_tready && s_llr_tuser)
      llr_blocks_started <= llr_blocks_started + 1;
  end

  // stream rates drawn again at the start of every period
  always @(posedge clk) begin
    if (percent_period != 0 && cycle % percent_period == 0) begin
      llr_valid_percent <= $urandom_range(stress[STRESS_HIGH+0], stress[STRESS_LOW+0]);
      dec_ready_percent <= $urandom_range(stress[STRESS_HIGH+1], stress[STRESS_LOW+1]);
      enc_valid_percent <= $urandom_range(stress[STRESS_HIGH+2], stress[STRESS_LOW+2]);
      enc_ready_percent <= $urandom_range(stress[STRESS_HIGH+3], stress[STRESS_LOW+3]);
    end
  end

  // descriptor queue levels, from accepted pushes and first beats taken
  logic dec_push_done;
  logic enc_push_done;
  logic llr_first_taken;
  logic llr_marker_cuts;
  logic enc_first_taken;
  int unsigned dec_taken;

  assign dec_push_done = apb_write_done && expected_refusal == '0 &&
      paddr[11:2] == ADDR_DEC_PUSH[11:2];
  assign enc_push_done = apb_write_done && expected_refusal == '0 &&
      paddr[11:2] == ADDR_ENC_PUSH[11:2];
  assign llr_first_taken = s_llr_tvalid && s_llr_tready && s_llr_tuser;
  assign llr_marker_cuts = llr_first_taken && llr_in_block;
  assign enc_first_taken = s_enc_tvalid && s_enc_tready && s_enc_tuser;

  // A start marker that cuts a block is held, and its descriptor leaves at
  // the edge after which s_llr_tready rises again. The testbench sees that
  // edge only in the following cycle, so the level of that cycle is read one
  // lower than the copy.
  assign dec_late_take = llr_marker_held && s_llr_tready;
  assign dec_taken = 32'(llr_first_taken && !llr_marker_cuts) + 32'(dec_late_take);

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      llr_marker_held <= 1'b0;
      llr_hold_cycles <= 0;
    end else if (llr_marker_cuts) begin
      llr_marker_held <= 1'b1;
      llr_hold_cycles <= 0;
    end else if (dec_late_take) begin
      llr_marker_held <= 1'b0;
    end else if (llr_marker_held) begin
      llr_hold_cycles <= llr_hold_cycles + 1;
    end
  end

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      dec_queue_model  <= 0;
      enc_queue_model  <= 0;
      enc_stall_cycles <= 0;
    end else begin
      dec_queue_model  <= dec_queue_model + 32'(dec_push_done) - dec_taken;
      enc_queue_model  <= enc_queue_model + 32'(enc_push_done) - 32'(enc_first_taken);
      enc_stall_cycles <= s_enc_tvalid && !s_enc_tready ? enc_stall_cycles + 1 : 0;
    end
  end

  // block counters and queue levels as the registers hold them
  always @(posedge clk) begin
    if (!tb_rst_n) begin
      dec_push_queued <= 1'b0;
      enc_push_queued <= 1'b0;
      dec_level_register <= 0;
      enc_level_register <= 0;
    end else begin
      dec_push_queued <= dec_push_done;
      enc_push_queued <= enc_push_done;
      dec_level_register <= dec_level_register + 32'(dec_push_queued) - dec_taken;
      enc_level_register <= enc_level_register + 32'(enc_push_queued) - 32'(enc_first_taken);
    end
    dec_done_register <= dec_blocks_done;
    enc_done_register <= enc_blocks_done;
  end

  // hint input rules and the pairing of lists with blocks
  logic hint_taken;
  logic hint_seeking;
  logic hint_holding_previous;
  int unsigned hint_checks;
  int unsigned hint_last_cycle;
  logic hint_last_room;
  int unsigned hint_bound_checks;
  int unsigned hint_hold_cycles;
  int unsigned hint_hold_stalled;
  int unsigned hint_holds_checked;
  int unsigned llr_first_cycle[MAX_BLOCKS];
  int unsigned llr_end_cycle;
  int unsigned llr_head_block;

  initial begin
    hint_errors = 0;
    hint_checks = 0;
    hint_last_cycle = 0;
    hint_last_room = 1'b0;
    hint_bound_checks = 0;
    hint_hold_cycles = 0;
    hint_hold_stalled = 0;
    hint_holds_checked = 0;
    hint_records_left = 0;
    hint_seeking = 1'b0;
    hint_holding_previous = 1'b0;
    llr_end_cycle = 0;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) llr_first_cycle[b] = NONE;
  end

  assign hint_taken = s_hint_tvalid && s_hint_tready;
  assign llr_head_block = section_start() + llr_blocks_started;

  // every hint beat that the design takes for a block lies before its first
  // llr beat, and no later one
  task automatic check_hint_pairing(int unsigned block, string when);
    if (hint_end(block) == NONE || hint_seeking) return;
    hint_checks++;
    if (hint_pointer !== hint_end(block)) begin
      $display("error: cycle %0d tag %h %s with %0d hint beats taken, the model has %0d", cycle,
               dec_desc[block][63:48], when, hint_pointer, hint_end(block));
      hint_errors++;
    end
  endtask

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      hint_records_left <= 0;
      hint_seeking <= reset_taken;
    end else if (hint_taken) begin
      hint_last_cycle <= cycle;

      // at most one block held in the three buffers, so that one is surely free
      hint_last_room <= llr_blocks_started <= dec_blocks_done + 1;
      if (s_hint_tuser) begin
        hint_records_left <= int'(s_hint_tdata[19:16]);
        hint_seeking <= 1'b0;
      end else if (hint_records_left != 0) begin
        hint_records_left <= hint_records_left - 1;
      end
    end

    // After a reset the rules wait for the next header, because the model
    // counts the beats dropped before it in the take of the next list.
    if (tb_rst_n && !ports_closed && !hint_seeking) begin
      if (s_hint_tready && llr_in_block && !llr_marker_held) begin
        $display("error: cycle %0d s_hint_tready high while a block loads", cycle);
        hint_errors++;
      end else if (s_hint_tready && !llr_in_block && !llr_marker_held &&
                   (dec_queue_model == 0 || !hint_enabled(llr_head_block))) begin
        $display("error: cycle %0d s_hint_tready high without a block with hints at the head of the queue",
                 cycle);
        hint_errors++;
      end
    end

    // the first llr beat of a block, or the rise of s_llr_tready for a held start marker
    if (tb_rst_n && llr_first_taken && !llr_marker_cuts) begin
      check_hint_pairing(llr_head_block, "started");
      if (hint_flags(llr_head_block)[HINT_BOUND] && hint_last_room) begin
        hint_bound_checks++;
        if (cycle - hint_last_cycle > HINT_FIRST_BEAT_BOUND) begin
          $display("error: tag %h first llr beat %0d cycles after the last beat of its list",
                   dec_desc[llr_head_block][63:48], cycle - hint_last_cycle);
          hint_errors++;
        end
      end
    end
    if (tb_rst_n && dec_late_take) check_hint_pairing(llr_head_block - 1, "took its held start marker");
    if (tb_rst_n && llr_first_taken && llr_head_block < MAX_BLOCKS) begin
      llr_first_cycle[llr_head_block] <= cycle;
    end
    if (tb_rst_n && s_llr_tvalid && s_llr_tready && (s_llr_tlast || llr_beat[128+KIND_END])) begin
      llr_end_cycle <= cycle;
    end

    // a servo that holds its list back must stall the llr input
    hint_holding_previous <= hint_holding;
    if (!tb_rst_n) begin
      hint_hold_cycles  <= 0;
      hint_hold_stalled <= 0;
    end else if (hint_holding && hint_marks[MARK_STALL]) begin
      hint_hold_cycles <= hint_hold_cycles + 1;
      if (s_llr_tvalid && !s_llr_tready) hint_hold_stalled <= hint_hold_stalled + 1;
    end else if (hint_holding_previous && hint_marks[MARK_STALL]) begin
      $display("%s: hint beat %0d held for %0d cycles, llr input stalled in %0d of them", test_name,
               hint_pointer, hint_hold_cycles, hint_hold_stalled);
      hint_holds_checked <= hint_holds_checked + 1;
      if (hint_hold_stalled < hint_hold_cycles / 2) begin
        $display("error: the llr input did not stall behind the held hint list");
        hint_errors++;
      end
      hint_hold_cycles  <= 0;
      hint_hold_stalled <= 0;
    end
  end

  // beats past the model's last take that an input dropping at once after a reset may have taken
  function automatic logic hint_dropped_after_reset(int unsigned final_beat);
    if (!hint_seeking || hint_pointer < final_beat) return 1'b0;
    for (int unsigned i = final_beat; i < hint_pointer; i++) begin
      if (u_hint_source.hint_in[i][64]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned hint_bounds_expected();
    int unsigned blocks;
    blocks = 0;
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (hint_flags(b)[HINT_BOUND]) blocks++;
    end
    return blocks;
  endfunction

  function automatic int unsigned hint_holds_expected();
    int unsigned holds;
    holds = 0;
    for (int unsigned i = 0; i < num_hint; i++) begin
      if (u_hint_source.hint_in[i][66+MARK_STALL]) holds++;
    end
    return holds;
  endfunction

  // a block with hints loads in as many cycles as the same block without them
  function automatic logic hint_timing_met();
    logic met;
    met = 1'b1;
    for (int unsigned p = 0; p < num_hint_pairs; p++) begin
      int unsigned hinted;
      int unsigned plain;
      int unsigned cycles[2];
      hinted = int'(hint_pairs[p][31:0]);
      plain  = int'(hint_pairs[p][63:32]);
      for (int unsigned i = 0; i < 2; i++) begin
        int unsigned block;
        block = i == 0 ? hinted : plain;
        if (block + 1 >= MAX_BLOCKS || llr_first_cycle[block] == NONE ||
            llr_first_cycle[block+1] == NONE) begin
          cycles[i] = NONE;
        end else begin
          cycles[i] = llr_first_cycle[block+1] - llr_first_cycle[block];
        end
      end
      $display("hint timing: tag %h with hints %0d cycles from its first llr beat to the next block, tag %h without %0d",
               dec_desc[hinted][63:48], cycles[0], dec_desc[plain][63:48], cycles[1]);
      if (cycles[0] == NONE || cycles[0] != cycles[1]) met = 1'b0;
    end
    return met;
  endfunction

  // ready rules of the input ports, checked where a test asks for them
  always @(posedge clk) begin
    if (queue_checks && tb_rst_n && !ports_closed) begin
      if (!llr_in_block && dec_queue_model == 0 && s_llr_tready) begin
        $display("error: cycle %0d s_llr_tready high between blocks with the decoder queue empty",
                 cycle);
        queue_errors <= queue_errors + 1;
      end
      if (llr_in_block && !llr_marker_held && !s_llr_tready) begin
        $display("error: cycle %0d s_llr_tready low within a block", cycle);
        queue_errors <= queue_errors + 1;
      end

      // a held start marker
      if (llr_marker_held && s_llr_tready && llr_hold_cycles == 0) begin
        $display("error: cycle %0d s_llr_tready high right after a start marker inside a block",
                 cycle);
        queue_errors <= queue_errors + 1;
      end
      if (dec_late_take && dec_queue_model == 0) begin
        $display("error: cycle %0d s_llr_tready rose for a held start marker, queue empty", cycle);
        queue_errors <= queue_errors + 1;
      end
      if (llr_marker_cuts && s_llr_tlast) begin
        $display("error: cycle %0d start marker with tlast inside a block, not timed", cycle);
        queue_errors <= queue_errors + 1;
      end
      if (!enc_in_in_block && enc_queue_model == 0 && s_enc_tready) begin
        $display("error: cycle %0d s_enc_tready high between blocks with the encoder queue empty",
                 cycle);
        queue_errors <= queue_errors + 1;
      end
    end
  end

  // irq pin against IRQ_STATUS and IRQ_ENABLE of the same cycle
  always @(posedge clk) begin
    if (tb_rst_n && !ports_closed) begin
      irq_checks <= irq_checks + 1;
      if (irq !== irq_expected) begin
        $display("error: cycle %0d irq %b with IRQ_STATUS %b and IRQ_ENABLE %b", cycle, irq,
                 irq_status_model, irq_enable_model);
        irq_errors <= irq_errors + 1;
      end
    end
  end

  // one encoder framing case in ERROR, ENC_FRAMING_TAG and IRQ_STATUS, then cleared
  task automatic check_enc_framing();
    string what;
    what = $sformatf("encoder framing case %0d", framing_checked);
    apb_check(ADDR_ERROR, {27'd0, error_model}, {"ERROR after ", what});
    apb_check(ADDR_ENC_FRAMING_TAG, {16'd0, framing_tag_seen[framing_checked]}, {
              "ENC_FRAMING_TAG after ", what});
    check_now(ADDR_IRQ_STATUS, {"IRQ_STATUS after ", what});
    apb_write(ADDR_ERROR, 32'(1 << ERROR_ENC_FRAMING));
    apb_write(ADDR_IRQ_STATUS, 32'(1 << IRQ_ERROR));
    apb_check(ADDR_ERROR, {27'd0, error_model}, {"ERROR cleared after ", what});
    framing_checked++;
  endtask

  function automatic int unsigned framing_expected();
    int unsigned events;
    events = 0;
    for (int unsigned i = 0; i < num_enc_in; i++) begin
      if (enc_in[i][ENC_EVENT]) events++;
    end
    return events;
  endfunction

  // encoder blocks whose start lies past an unchecked framing case wait
  function automatic logic encoder_push_allowed(int unsigned block);
    int unsigned events;
    events = 0;
    for (int unsigned i = 0; i < enc_in_start(block) && i < num_enc_in; i++) begin
      if (enc_in[i][ENC_EVENT]) events++;
    end
    return framing_checked >= events;
  endfunction

  // first decoder block since the last reset, where the counters start again
  function automatic int unsigned section_start();
    return reset_taken ? first_after_reset : 0;
  endfunction

  // model enable counts of the first count decoded blocks from there, from their status beats
  function automatic longint unsigned model_enable(int unsigned count);
    longint unsigned sum;
    int unsigned first;
    sum   = 0;
    first = section_start();
    for (int unsigned b = first; b < first + count && b < num_dec_blocks; b++) begin
      sum += longint'(dec_out[status_start(b)+2][31:0]);
    end
    return sum;
  endfunction

  // STAT_ENABLE_LO, then STAT_ENABLE_HI, which must return bits 63:32 held at the LO read
  task automatic enable_pair_read();
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned lower;
    longint unsigned upper;
    longint unsigned value;
    lower = model_enable(dec_blocks_done);
    apb_read(ADDR_STAT + 12'(4 * STAT_ENABLE_LO), low);
    if (apb_aborted) return;
    upper = model_enable(llr_blocks_started);
    apb_read(ADDR_STAT + 12'(4 * STAT_ENABLE_HI), high);
    if (apb_aborted) return;
    apb_checks++;
    value = {high, low};
    $display("enable counter read %0d while decoding, model bounds %0d to %0d", value, lower,
             upper);
    if (value < lower || value > upper || value < enable_previous) begin
      $display("error: STAT_ENABLE pair %0d outside %0d to %0d or below the previous read %0d",
               value, lower, upper, enable_previous);
      apb_errors++;
    end
    if (lower[63:32] == upper[63:32] && high !== upper[63:32]) begin
      $display("error: STAT_ENABLE_HI read %h, expected %h", high, upper[63:32]);
      apb_errors++;
    end
    enable_previous = value;
  endtask

  // sums of status beat 0 fields over the first count decoded blocks since the last reset
  function automatic longint unsigned model_sum(int unsigned count, int unsigned low,
                                                int unsigned width);
    longint unsigned sum;
    int unsigned first;
    sum   = 0;
    first = section_start();
    for (int unsigned b = first; b < first + count && b < num_dec_blocks; b++) begin
      sum += longint'((dec_out[status_start(b)][63:0] >> low) & ((64'd1 << width) - 1));
    end
    return sum;
  endfunction

  // blocks with a hinted position among the first count decoded since the last reset
  function automatic int unsigned model_hinted(int unsigned count);
    int unsigned blocks;
    int unsigned first;
    blocks = 0;
    first  = section_start();
    for (int unsigned b = first; b < first + count && b < num_dec_blocks; b++) begin
      if (dec_out[status_start(b)+2][48:32] != 0) blocks++;
    end
    return blocks;
  endfunction

  // register value in the access cycle of the last read
  function automatic logic [31:0] register_value(logic [11:0] address);
    case (address)
      ADDR_QUEUE_LEVEL: return {21'd0, 3'(read_enc_level), 5'd0, 3'(read_dec_level)};
      ADDR_ERROR: return {27'd0, read_error};
      ADDR_IRQ_STATUS: return {28'd0, read_irq_status};
      ADDR_STAT: return read_dec_done;
      ADDR_STAT + 12'h4: return 32'(read_dec_done) - 32'(model_sum(read_dec_done, 20, 1));
      ADDR_STAT + 12'h8: return read_enc_done;
      ADDR_STAT + 12'hc: return 32'(model_sum(read_dec_done, 16, 4));
      ADDR_STAT + 12'h10: return 32'(model_sum(read_dec_done, 32, 17));
      ADDR_STAT + 12'h14: return 32'(model_sum(read_dec_done, 22, 1));
      ADDR_STAT_RETURNED: return read_ret_done;
      ADDR_STAT_HINTED: return model_hinted(read_dec_done);
      default: return 'x;
    endcase
  endfunction

  // a register against the testbench's view of it at the read
  task automatic check_now(input logic [11:0] address, input string what);
    logic [31:0] data;
    logic [31:0] expected;
    apb_read(address, data);
    if (apb_aborted) return;
    expected = register_value(address);
    apb_checks++;
    if (data !== expected) begin
      $display("error: cycle %0d %s read %h, expected %h", cycle, what, data, expected);
      apb_errors++;
    end
  endtask

  // one random register access while blocks run
  task automatic random_access();
    int unsigned done;
    logic [31:0] clear;
    case ($urandom_range(
        6
    ))
      0: check_record("random read: ", done);
      1: begin
        check_now(ADDR_STAT, "STAT_DEC_BLOCKS");
        check_now(ADDR_STAT + 12'h4, "STAT_DEC_FAILED");
        check_now(ADDR_STAT + 12'h8, "STAT_ENC_BLOCKS");
        check_now(ADDR_STAT_RETURNED, "STAT_RETURNED");
        if (num_hint != 0) check_now(ADDR_STAT_HINTED, "STAT_HINTED");
      end
      2: begin
        check_now(ADDR_STAT + 12'hc, "STAT_HALF_ITERS while decoding");
        check_now(ADDR_STAT + 12'h10, "STAT_CORRECTED while decoding");
        check_now(ADDR_STAT + 12'h14, "STAT_DEC_FRAMING while decoding");
      end
      3: enable_pair_read();
      4: begin
        check_now(ADDR_IRQ_STATUS, "IRQ_STATUS while decoding");
        check_now(ADDR_ERROR, "ERROR while decoding");
      end
      5: begin
        clear = 32'($urandom_range(15));
        apb_write(ADDR_IRQ_STATUS, clear);
        check_now(ADDR_IRQ_STATUS, "IRQ_STATUS after a clear");
      end
      default: check_now(ADDR_QUEUE_LEVEL, "QUEUE_LEVEL while decoding");
    endcase
    random_reads_done++;
    next_random_read = cycle + $urandom_range(2 * read_period);
  endtask

  // ERROR, QUEUE_LEVEL and IRQ_STATUS after refused pushes, then the error cleared
  task automatic refusal_check(input logic [4:0] refused, input string what);
    check_now(ADDR_QUEUE_LEVEL, {"QUEUE_LEVEL after ", what});
    check_now(ADDR_ERROR, {"ERROR after ", what});
    if (read_error != refused) begin
      $display("error: %s, the testbench expects ERROR %b instead of %b", what, read_error,
               refused);
      apb_errors++;
    end
    check_now(ADDR_IRQ_STATUS, {"IRQ_STATUS after ", what});
    apb_write(ADDR_ERROR, 32'h1f);
    apb_write(ADDR_IRQ_STATUS, 32'(1 << IRQ_ERROR));
    check_now(ADDR_ERROR, {"ERROR cleared after ", what});
  endtask

  // The next block's list lies past the beat at which the hint source stops
  // before the next reset, so the input holds the llr source until then, also
  // for beats that it will drop.
  function automatic logic llr_held_by_hints();
    int unsigned block;
    block = section_start() + llr_blocks_started;
    return hint_enabled(block) && hint_pointer >= hint_limit &&
        (hint_end(block) == NONE || hint_pointer < hint_end(block));
  endfunction

  // the next encoder block waits for the llr source
  function automatic logic encoder_gated();
    return enc_queue_model == 0 && enc_pushed < enc_section_end &&
        enc_push_delay[enc_pushed][31:30] == 2'b01 && !encoder_push_due(enc_pushed);
  endfunction

  // Pushes to full queues, with both sources held before their next first
  // beat and no start marker held, so that no descriptor leaves a queue
  // meanwhile. An invalid push to each queue comes first, and the push to a
  // full queue has an invalid field in about half of the cases.
  task automatic full_push();
    logic [ 31:0] resets_at_start;
    logic [ 31:0] level;
    logic [  4:0] refused;
    logic [  4:0] bits;
    logic [159:0] words;
    logic [ 63:0] encoder_words;
    resets_at_start = resets_done;
    source_hold = 1'b1;
    psel <= 1'b0;
    @(posedge clk);

    // The hold keeps every later reset back until the round ends, but one
    // triggered at the edge at which it began still comes, so the round gives way.
    if (reset_request || resets_done != resets_at_start) begin
      source_hold = 1'b0;
      return;
    end

    // A first beat already on offer or a held start marker is let through,
    // with its descriptor if the queue is empty, except an encoder block that
    // waits for the llr source.
    while (llr_marker_held || (s_llr_tvalid && s_llr_tuser && !llr_held_by_hints()) ||
           (s_enc_tvalid && s_enc_tuser && !encoder_gated())) begin
      if ((llr_marker_held || (s_llr_tvalid && s_llr_tuser && !llr_held_by_hints())) &&
          dec_queue_model == 0 &&
          dec_pushed < dec_section_end) begin
        push_decoder(dec_pushed);
        dec_pushed++;
      end else if (s_enc_tvalid && s_enc_tuser && !encoder_gated() && enc_queue_model == 0 &&
                   enc_pushed < enc_section_end) begin
        push_encoder(enc_pushed);
        enc_pushed++;
      end
      psel <= 1'b0;
      @(posedge clk);
    end
    check_now(ADDR_QUEUE_LEVEL, "QUEUE_LEVEL with the sources held");
    level   = {21'd0, 3'(read_enc_level), 5'd0, 3'(read_dec_level)};

    // invalid pushes
    refused = '0;
    if (num_dec_blocks != 0) begin
      bits = 5'(1 << ERROR_DEC_INVALID);
      if (level[2:0] == 3'(QUEUE_DEPTH)) bits[ERROR_DEC_FULL] = 1'b1;
      expected_refusal <= bits;
      push_decoder_words(invalid_decoder_words(dec_desc[0], $urandom_range(8)));
      expected_refusal <= '0;
      refused |= bits;
    end
    if (num_enc_blocks != 0) begin
      bits = 5'(1 << ERROR_ENC_INVALID);
      if (level[10:8] == 3'(QUEUE_DEPTH)) bits[ERROR_ENC_FULL] = 1'b1;
      expected_refusal <= bits;
      push_encoder_words(invalid_encoder_words(enc_desc[0], $urandom_range(3)));
      expected_refusal <= '0;
      refused |= bits;
    end
    if (refused != '0) begin
      invalid_refusals++;
      refusal_check(refused, "invalid pushes with the sources held");
    end

    // fill both queues
    while (level[2:0] < 3'(QUEUE_DEPTH) && dec_pushed < dec_section_end) begin
      push_decoder(dec_pushed);
      dec_pushed++;
      level[2:0]++;
    end
    while (level[10:8] < 3'(QUEUE_DEPTH) && enc_pushed < enc_section_end &&
           enc_push_delay[enc_pushed] == NONE) begin
      push_encoder(enc_pushed);
      enc_pushed++;
      level[10:8]++;
    end

    // one more push to each full queue
    refused = '0;
    if (level[2:0] == 3'(QUEUE_DEPTH)) begin
      bits  = 5'(1 << ERROR_DEC_FULL);
      words = dec_desc[dec_pushed%num_dec_blocks];
      if ($urandom_range(1) == 1) begin
        words = invalid_decoder_words(words, $urandom_range(8));
        bits[ERROR_DEC_INVALID] = 1'b1;
      end
      expected_refusal <= bits;
      push_decoder_words(words);
      expected_refusal <= '0;
      dec_full_refusals++;
      refused |= bits;
    end
    if (level[10:8] == 3'(QUEUE_DEPTH)) begin
      bits = 5'(1 << ERROR_ENC_FULL);
      encoder_words = enc_desc[enc_pushed%num_enc_blocks];
      if ($urandom_range(1) == 1) begin
        encoder_words = invalid_encoder_words(encoder_words, $urandom_range(3));
        bits[ERROR_ENC_INVALID] = 1'b1;
      end
      expected_refusal <= bits;
      push_encoder_words(encoder_words);
      expected_refusal <= '0;
      enc_full_refusals++;
      refused |= bits;
    end
    if (refused != '0) begin
      refusal_check(refused, "pushes to a full queue");
      full_pushes_done++;
      section_rounds++;
    end
    source_hold = 1'b0;
  endtask

  // An encoder descriptor with a delay waits until the block's first beat has
  // stalled for that many cycles. With bit 31 set it waits only until the
  // source is within bits 15:0 beats of that first beat, so that the push
  // lands near the end of the block before, and with bit 30 set until the llr
  // source has reached beat bits 29:0. The tail of a block cut by a reset is
  // dropped only once a descriptor is queued, so the other delays end there.
  function automatic logic encoder_push_due(int unsigned block);
    if (enc_push_delay[block] == NONE) return 1'b1;
    if (enc_push_delay[block][31:30] == 2'b01) begin
      return llr_pointer >= enc_push_delay[block][29:0] || llr_held_by_hints();
    end
    if (enc_drop_tail) return 1'b1;
    if (enc_push_delay[block][31]) begin
      return enc_in_pointer + enc_push_delay[block][15:0] >= enc_in_start(block);
    end
    return enc_in_pointer == enc_in_start(
        block
    ) && s_enc_tvalid && !s_enc_tready && enc_stall_cycles >= enc_push_delay[block];
  endfunction

  // apb sequence
  task automatic final_checks();
    int unsigned expected_stats[STAT_COUNT];
    string names[STAT_COUNT];
    names = '{
        "STAT_DEC_BLOCKS",
        "STAT_DEC_FAILED",
        "STAT_ENC_BLOCKS",
        "STAT_HALF_ITERS",
        "STAT_CORRECTED",
        "STAT_DEC_FRAMING",
        "STAT_ENABLE_LO",
        "STAT_ENABLE_HI"
    };

    // STAT_ENABLE_HI is read right after STAT_ENABLE_LO, which latches it
    for (int unsigned i = 0; i < STAT_COUNT; i++) begin
      apb_check(ADDR_STAT + 12'(4 * i), plan[PLAN_STATS+i], names[i]);
    end
    apb_check(ADDR_STAT_RETURNED, plan[PLAN_STAT_RETURNED], "STAT_RETURNED");
    if (num_hint != 0) apb_check(ADDR_STAT_HINTED, plan[PLAN_STAT_HINTED], "STAT_HINTED");
    apb_check(ADDR_ERROR, {27'd0, error_model}, "ERROR");
    if (plan[PLAN_ENC_FRAMING_TAG] != NONE) begin
      apb_check(ADDR_ENC_FRAMING_TAG, plan[PLAN_ENC_FRAMING_TAG], "ENC_FRAMING_TAG at the end");
    end
    check_now(ADDR_IRQ_STATUS, "IRQ_STATUS");
    apb_check(ADDR_IRQ_ENABLE, {28'd0, irq_enable_setting}, "IRQ_ENABLE");
    apb_check(ADDR_QUEUE_LEVEL, '0, "QUEUE_LEVEL");
    if (!irq_cleared && {28'd0, irq_status_model} !== plan[PLAN_IRQ_STATUS]) begin
      $display("error: interrupt events seen %b, the model expects %b", irq_status_model,
               plan[PLAN_IRQ_STATUS][IRQ_W-1:0]);
      apb_errors++;
    end
  endtask

  task automatic after_release();
    apb_check(ADDR_ID, ID_VALUE, "ID in the first cycle after reset");
    if (irq_enable_setting != '0) begin
      apb_write(ADDR_IRQ_ENABLE, {28'd0, irq_enable_setting});
    end
  endtask

  initial begin
    logic [31:0] level;
    int unsigned dec_limit;
    int unsigned enc_limit_blocks;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    after_release();
    apb_check(ADDR_CONFIG, CONFIG_VALUE, "CONFIG");
    if (plan[PLAN_REGISTER_CHECKS][0]) register_checks();
    if (num_refused != 0) short_refusals();
    forever begin
      dec_limit = dec_section_end;
      enc_limit_blocks = enc_section_end;
      if (resets_handled != resets_done) begin
        wait (rst_n === 1'b1);
        resets_handled = resets_done;
        dec_pushed = first_after_reset;
        enc_pushed = enc_first_after_reset;
        status_checked = 0;
        ret_checked = 0;
        enable_previous = 0;
        section_rounds = 0;
        after_release();
      end else if (status_checked < dec_blocks_done) begin
        check_last_status();
      end else if (ret_checked < ret_frames_done) begin
        check_now(ADDR_STAT_RETURNED, "STAT_RETURNED");
        if (!apb_aborted) ret_checked = read_ret_done;
      end else if (framing_checked < framing_seen && framing_settle == 0) begin
        check_enc_framing();
      end else if (enable_reads_done < enable_reads && cycle >= next_enable_read &&
                   cycle - last_engine_cycle < 4 && !reset_taken) begin
        enable_pair_read();
        enable_reads_done++;
        next_enable_read = cycle + 600;
      end else if (full_pushes_done < full_pushes && dec_blocks_done >= 3 * section_rounds &&
                   dec_pushed + QUEUE_DEPTH < dec_limit && !reset_request) begin
        full_push();
      end else if (read_period != 0 && cycle >= next_random_read && out_pointer < num_out) begin
        random_access();
      end else if (race_armed && !race_release && m_dec_tvalid && !m_dec_tready &&
                   out_pointer < num_out && dec_out[out_pointer][66]) begin
        shadow_race();
      end else if (!race_armed && races_done < shadow_races && dec_blocks_done >= 1 &&
                   out_block < num_dec_blocks) begin
        race_armed = 1'b1;
      end else if (dec_pushed < dec_limit || enc_pushed < enc_limit_blocks) begin
        apb_read(ADDR_QUEUE_LEVEL, level);
        if (!apb_aborted && queue_checks && level !== register_value(ADDR_QUEUE_LEVEL)) begin
          $display("error: cycle %0d QUEUE_LEVEL read %h, expected decoder %0d encoder %0d", cycle,
                   level, read_dec_level, read_enc_level);
          apb_errors++;
        end
        if (!apb_aborted && dec_pushed < dec_limit && 32'(level[2:0]) < QUEUE_DEPTH) begin
          push_decoder(dec_pushed);
          if (!apb_aborted) dec_pushed++;
        end
        if (!apb_aborted && enc_pushed < enc_limit_blocks && 32'(level[10:8]) < QUEUE_DEPTH &&
            encoder_push_allowed(
                enc_pushed
            ) && encoder_push_due(
                enc_pushed
            )) begin
          if (enc_push_delay[enc_pushed] != NONE && enc_push_delay[enc_pushed][31]) begin
            $display("encoder block %0d pushed %0d beats before its first beat", enc_pushed,
                     enc_in_start(enc_pushed) - enc_in_pointer);
            delayed_pushes++;
          end else if (enc_push_delay[enc_pushed] != NONE && enc_push_delay[enc_pushed][30]) begin
            $display("encoder block %0d pushed at llr beat %0d", enc_pushed, llr_pointer);
          end else if (enc_push_delay[enc_pushed] != NONE) begin
            $display("encoder block %0d pushed after its first beat stalled for %0d cycles",
                     enc_pushed, enc_stall_cycles);
            delayed_pushes++;
          end
          push_encoder(enc_pushed);
          if (!apb_aborted) enc_pushed++;
        end
      end else if (out_pointer == num_out && enc_out_pointer == num_enc_out && ret_pointer == num_ret &&
                   ret_checked == ret_frames_done &&
                   (engine_pointer == num_engine || engine_check == 0) &&
                   status_checked == dec_blocks_done &&
                   framing_checked == framing_seen && framing_settle == 0) begin
        psel <= 1'b0;
        repeat (100) @(posedge clk);
        final_checks();
        finished = 1'b1;
        break;
      end else begin
        psel <= 1'b0;
        @(posedge clk);
      end
    end
  end

  // cover points of the test plan
  localparam int unsigned NUM_COVERS = 77;
  localparam int unsigned COVER_CODES = 0;
  localparam int unsigned COVER_EARLY_EXIT = 9;
  localparam int unsigned COVER_ZERO_EXIT = 10;
  localparam int unsigned COVER_NOT_CONVERGED = 11;
  localparam int unsigned COVER_REDUCED = 12;
  localparam int unsigned COVER_SKIPPED = 13;
  localparam int unsigned COVER_OVERLOAD = 14;
  localparam int unsigned COVER_EARLY_TLAST = 15;
  localparam int unsigned COVER_CUT_BY_TUSER = 16;
  localparam int unsigned COVER_MISSING_TLAST = 17;
  localparam int unsigned COVER_LONG = 18;
  localparam int unsigned COVER_STRAY = 19;
  localparam int unsigned COVER_DROPPED_AFTER_RESET = 20;
  localparam int unsigned COVER_DEC_FULL = 21;
  localparam int unsigned COVER_ENC_FULL = 22;
  localparam int unsigned COVER_INVALID = 23;
  localparam int unsigned COVER_DEC_STALL = 24;
  localparam int unsigned COVER_ENC_STALL = 25;
  localparam int unsigned COVER_RESET_MID = 26;
  localparam int unsigned COVER_APB_AFTER_RESET = 30;
  localparam int unsigned COVER_LLR_AFTER_RESET = 31;
  localparam int unsigned COVER_ENC_AFTER_RESET = 32;
  localparam int unsigned COVER_SHADOW_RACE = 33;
  localparam int unsigned COVER_IRQ = 34;
  localparam int unsigned COVER_FAILED_BLOCK = 35;
  localparam int unsigned COVER_LLR_STALL = 36;
  localparam int unsigned COVER_ENC_IN_STALL = 37;
  localparam int unsigned COVER_FIRST_BEAT_AFTER_RESET = 38;
  localparam int unsigned COVER_ENGINE_BEAT = 39;
  localparam int unsigned COVER_ENC_FRAMING = 40;
  localparam int unsigned COVER_ENABLE_READ = 41;
  localparam int unsigned COVER_ROW_SHORT = 42;
  localparam int unsigned COVER_COL_SHORT = 43;
  localparam int unsigned COVER_ROW_ODD = 44;
  localparam int unsigned COVER_COL_ODD = 45;
  localparam int unsigned COVER_HALF_ROW_GROUP = 46;
  localparam int unsigned COVER_HALF_COL_GROUP = 47;
  localparam int unsigned COVER_REFUSED_SHORTENING = 48;
  localparam int unsigned COVER_REFUSED_STRIDE = 49;
  localparam int unsigned COVER_SIZE_CHANGE = 50;
  localparam int unsigned COVER_RET_FRAME = 51;
  localparam int unsigned COVER_RET_LIMIT = 52;
  localparam int unsigned COVER_RET_ODD = 56;
  localparam int unsigned COVER_RET_STALL = 57;
  localparam int unsigned COVER_RET_RESET_MID = 58;
  localparam int unsigned COVER_RET_SUCCESS = 59;
  localparam int unsigned COVER_RET_BACK_TO_BACK = 60;
  localparam int unsigned COVER_RET_AFTER_RESET = 61;
  localparam int unsigned COVER_RET_DECODER_STALL = 62;
  localparam int unsigned COVER_HINT_MATCHED = 63;
  localparam int unsigned COVER_HINT_MISMATCH = 64;
  localparam int unsigned COVER_HINT_COUNT_HIGH = 65;
  localparam int unsigned COVER_HINT_EARLY_TLAST = 66;
  localparam int unsigned COVER_HINT_MISSING_TLAST = 67;
  localparam int unsigned COVER_HINT_CUT = 68;
  localparam int unsigned COVER_HINT_DROPPED = 69;
  localparam int unsigned COVER_HINT_OVERLOAD = 70;
  localparam int unsigned COVER_HINT_TRACKS_32 = 71;
  localparam int unsigned COVER_HINT_LLR_STALL = 72;
  localparam int unsigned COVER_HINT_RESET_MID = 73;
  localparam int unsigned COVER_HINT_BACK_TO_BACK = 74;
  localparam int unsigned COVER_HINT_AFTER_RESET = 75;
  localparam int unsigned COVER_HINT_STALL = 76;
  localparam int unsigned BACK_TO_BACK_CYCLES = 16;
  localparam int unsigned HINT_BACK_TO_BACK_CYCLES = 32;

  logic [NUM_COVERS-1:0] cover_hit;
  int unsigned cover_count[NUM_COVERS];
  string cover_name[NUM_COVERS];
  logic first_cycle_after_reset;
  logic first_dec_beat_after_reset;
  logic half_group_beat;
  int unsigned llr_block_index;
  logic ret_done_event;
  logic [3:0] frame_limit;

  assign ret_done_event = tb_rst_n && m_ret_tvalid && m_ret_tready && m_ret_tlast &&
      ret_frame_block < num_dec_blocks;
  assign frame_limit = ret_frame_block < num_dec_blocks ? dec_desc[ret_frame_block][7:4] : '0;

  assign half_group_beat = tb_rst_n && u_dut.engine_out_valid == 16'h00ff &&
      engine_pointer < num_engine;
  assign llr_block_index = section_start() + llr_blocks_started;
  assign first_cycle_after_reset = tb_rst_n && reset_taken && release_edges == 0;

  always_comb begin
    cover_hit = '0;
    for (int unsigned code = 0; code < 9; code++) begin
      cover_hit[COVER_CODES+code] = block_done_pulse &&
          block_done_flags[FLAG_CODES+:4] == 4'({code / 3, 2'(code % 3)});
    end
    cover_hit[COVER_EARLY_EXIT] = block_done_pulse && block_done_flags[FLAG_EARLY_EXIT];
    cover_hit[COVER_ZERO_EXIT] = block_done_pulse && block_done_flags[FLAG_ZERO_EXIT];
    cover_hit[COVER_NOT_CONVERGED] = block_done_pulse && block_done_flags[FLAG_NOT_CONVERGED];
    cover_hit[COVER_REDUCED] = block_done_pulse && block_done_flags[FLAG_REDUCED];
    cover_hit[COVER_SKIPPED] = block_done_pulse && block_done_flags[FLAG_SKIPPED];
    cover_hit[COVER_OVERLOAD] = block_done_pulse && block_done_flags[FLAG_OVERLOAD];
    cover_hit[COVER_EARLY_TLAST] = block_done_pulse && block_done_flags[FLAG_EARLY_TLAST];
    cover_hit[COVER_CUT_BY_TUSER] = block_done_pulse && block_done_flags[FLAG_CUT_BY_TUSER];
    cover_hit[COVER_MISSING_TLAST] = block_done_pulse && block_done_flags[FLAG_MISSING_TLAST];
    cover_hit[COVER_LONG] = block_done_pulse && block_done_flags[FLAG_LONG];
    cover_hit[COVER_STRAY] = block_done_pulse && block_done_flags[FLAG_STRAY_BEFORE];
    cover_hit[COVER_DROPPED_AFTER_RESET] = reset_taken && s_llr_tvalid && s_llr_tready &&
        llr_pointer < reset_marker;
    cover_hit[COVER_DEC_FULL] = counter_moved[0];
    cover_hit[COVER_ENC_FULL] = counter_moved[1];
    cover_hit[COVER_INVALID] = counter_moved[2];
    cover_hit[COVER_DEC_STALL] = tb_rst_n && m_dec_tvalid && !m_dec_tready;
    cover_hit[COVER_ENC_STALL] = tb_rst_n && m_enc_tvalid && !m_enc_tready;
    for (int unsigned stream = 0; stream < 4; stream++) begin
      cover_hit[COVER_RESET_MID+stream] = reset_taken && !reset_sampled && reset_mid[stream];
    end
    cover_hit[COVER_APB_AFTER_RESET] = first_cycle_after_reset && psel && !penable;
    cover_hit[COVER_LLR_AFTER_RESET] = first_cycle_after_reset && s_llr_tvalid;
    cover_hit[COVER_ENC_AFTER_RESET] = first_cycle_after_reset && s_enc_tvalid;
    cover_hit[COVER_SHADOW_RACE] = counter_moved[3];
    cover_hit[COVER_IRQ] = tb_rst_n && irq;
    cover_hit[COVER_FAILED_BLOCK] = block_done_pulse && !block_done_flags[FLAG_SUCCESS];
    cover_hit[COVER_LLR_STALL] = tb_rst_n && !ports_closed && s_llr_tvalid && !s_llr_tready;
    cover_hit[COVER_ENC_IN_STALL] = tb_rst_n && !ports_closed && s_enc_tvalid && !s_enc_tready;
    cover_hit[COVER_FIRST_BEAT_AFTER_RESET] = first_dec_beat_after_reset && m_dec_tvalid &&
        m_dec_tready && m_dec_tuser[0];
    cover_hit[COVER_ENGINE_BEAT] = tb_rst_n && u_dut.engine_out_valid == '1;
    cover_hit[COVER_ENC_FRAMING] = enc_framing_event;
    cover_hit[COVER_ENABLE_READ] = psel && penable && pready && !pwrite &&
        paddr == ADDR_STAT + 12'(4 * STAT_ENABLE_LO) && u_dut.engine_out_valid != '0;
    cover_hit[COVER_ROW_SHORT] = block_done_pulse && block_done_flags[FLAG_ROW_SHORT];
    cover_hit[COVER_COL_SHORT] = block_done_pulse && block_done_flags[FLAG_COL_SHORT];
    cover_hit[COVER_ROW_ODD] = block_done_pulse && block_done_flags[FLAG_ROW_ODD];
    cover_hit[COVER_COL_ODD] = block_done_pulse && block_done_flags[FLAG_COL_ODD];
    cover_hit[COVER_HALF_ROW_GROUP] = half_group_beat &&
        !engine_expect[engine_pointer][ENGINE_COLUMN];
    cover_hit[COVER_HALF_COL_GROUP] = half_group_beat &&
        engine_expect[engine_pointer][ENGINE_COLUMN];
    cover_hit[COVER_REFUSED_SHORTENING] = counter_moved[4];
    cover_hit[COVER_REFUSED_STRIDE] = counter_moved[5];

    // a block of another size starts while the one before it is still in flight
    cover_hit[COVER_SIZE_CHANGE] = llr_first_taken && llr_block_index < num_dec_blocks &&
        dec_flags[llr_block_index][FLAG_SIZE_CHANGE] && out_block < llr_block_index;

    // return output
    cover_hit[COVER_RET_FRAME] = ret_done_event;
    cover_hit[COVER_RET_LIMIT+0] = ret_done_event && frame_limit == 4'd0;
    cover_hit[COVER_RET_LIMIT+1] = ret_done_event && frame_limit == 4'd1;
    cover_hit[COVER_RET_LIMIT+2] = ret_done_event && frame_limit == 4'd2;
    cover_hit[COVER_RET_LIMIT+3] = ret_done_event && frame_limit == 4'd8;
    cover_hit[COVER_RET_ODD] = ret_done_event && dec_flags[ret_frame_block][FLAG_ROW_ODD] &&
        dec_flags[ret_frame_block][FLAG_COL_ODD];
    cover_hit[COVER_RET_STALL] = tb_rst_n && m_ret_tvalid && !m_ret_tready;
    cover_hit[COVER_RET_RESET_MID] = reset_taken && !reset_sampled && reset_mid[STREAM_RET];
    cover_hit[COVER_RET_SUCCESS] = block_done_pulse && block_done_flags[FLAG_SUCCESS] &&
        block_done_flags[FLAG_RETURN_EN];
    cover_hit[COVER_RET_BACK_TO_BACK] = tb_rst_n && m_ret_tvalid && m_ret_tuser &&
        ret_frames_done != 0 && cycle - ret_last_cycle <= BACK_TO_BACK_CYCLES;
    cover_hit[COVER_RET_AFTER_RESET] = first_cycle_after_reset && m_ret_tready;
    cover_hit[COVER_RET_DECODER_STALL] = ret_hold_active && s_llr_tvalid && !s_llr_tready;

    // hint input
    cover_hit[COVER_HINT_MATCHED] = block_done_pulse && block_done_hints[HINT_MATCHED] &&
        block_done_hints[HINT_HINTED];
    cover_hit[COVER_HINT_MISMATCH] = block_done_pulse && block_done_hints[HINT_MISMATCH];
    cover_hit[COVER_HINT_COUNT_HIGH] = block_done_pulse && block_done_hints[HINT_COUNT_HIGH];
    cover_hit[COVER_HINT_EARLY_TLAST] = block_done_pulse && block_done_hints[HINT_EARLY_TLAST];
    cover_hit[COVER_HINT_MISSING_TLAST] = block_done_pulse && block_done_hints[HINT_MISSING_TLAST];
    cover_hit[COVER_HINT_CUT] = block_done_pulse && block_done_hints[HINT_CUT];
    cover_hit[COVER_HINT_DROPPED] = tb_rst_n && hint_taken && !s_hint_tuser &&
        (hint_marks[MARK_DROP] || hint_seeking);
    cover_hit[COVER_HINT_OVERLOAD] = block_done_pulse && block_done_hints[HINT_OVERLOAD];
    cover_hit[COVER_HINT_TRACKS_32] = block_done_pulse && block_done_hints[HINT_TRACKS_32];
    cover_hit[COVER_HINT_LLR_STALL] = tb_rst_n && !ports_closed && s_llr_tvalid && !s_llr_tready &&
        s_llr_tuser && !llr_in_block && hint_enabled(llr_head_block) && !s_hint_tvalid &&
        hint_end(llr_head_block) != NONE && hint_pointer < hint_end(llr_head_block);
    cover_hit[COVER_HINT_RESET_MID] = reset_taken && !reset_sampled && reset_mid[STREAM_HINT];
    cover_hit[COVER_HINT_BACK_TO_BACK] = tb_rst_n && llr_first_taken && !llr_marker_cuts &&
        hint_enabled(llr_head_block) && llr_head_block > section_start() &&
        !hint_enabled(llr_head_block - 1) && cycle - llr_end_cycle <= HINT_BACK_TO_BACK_CYCLES;
    cover_hit[COVER_HINT_AFTER_RESET] = first_cycle_after_reset && s_hint_tvalid;
    cover_hit[COVER_HINT_STALL] = tb_rst_n && !ports_closed && s_hint_tvalid && !s_hint_tready;
  end

  for (genvar i = 0; i < NUM_COVERS; i++) begin : g_cover
    cover property (@(posedge clk) cover_hit[i]);
  end

  initial begin
    for (int unsigned i = 0; i < NUM_COVERS; i++) cover_count[i] = 0;
    first_dec_beat_after_reset = 1'b0;
    for (int unsigned code = 0; code < 9; code++) begin
      cover_name[COVER_CODES+code] =
          $sformatf("code row %0d column %0d decoded", code % 3, code / 3);
    end
    cover_name[COVER_EARLY_EXIT] = "early exit";
    cover_name[COVER_ZERO_EXIT] = "zero-iteration exit";
    cover_name[COVER_NOT_CONVERGED] = "half-iteration limit without convergence";
    cover_name[COVER_REDUCED] = "pattern reduction";
    cover_name[COVER_SKIPPED] = "skipped line";
    cover_name[COVER_OVERLOAD] = "erasure overload";
    cover_name[COVER_EARLY_TLAST] = "framing, early tlast";
    cover_name[COVER_CUT_BY_TUSER] = "framing, tuser inside a block";
    cover_name[COVER_MISSING_TLAST] = "framing, missing tlast";
    cover_name[COVER_LONG] = "framing, long block";
    cover_name[COVER_STRAY] = "framing, beats before a start marker";
    cover_name[COVER_DROPPED_AFTER_RESET] = "framing, beat dropped after reset";
    cover_name[COVER_DEC_FULL] = "decoder push refused, queue full";
    cover_name[COVER_ENC_FULL] = "encoder push refused, queue full";
    cover_name[COVER_INVALID] = "push refused, invalid field";
    cover_name[COVER_DEC_STALL] = "decoded output stall";
    cover_name[COVER_ENC_STALL] = "encoder output stall";
    cover_name[COVER_RESET_MID+STREAM_LLR] = "reset in mid-block, llr input";
    cover_name[COVER_RESET_MID+STREAM_DEC_OUT] = "reset in mid-block, decoded output";
    cover_name[COVER_RESET_MID+STREAM_ENC_IN] = "reset in mid-block, encoder input";
    cover_name[COVER_RESET_MID+STREAM_ENC_OUT] = "reset in mid-block, encoder output";
    cover_name[COVER_APB_AFTER_RESET] = "apb access in the first cycle after reset";
    cover_name[COVER_LLR_AFTER_RESET] = "llr beat offered in the first cycle after reset";
    cover_name[COVER_ENC_AFTER_RESET] = "encoder beat offered in the first cycle after reset";
    cover_name[COVER_SHADOW_RACE] = "last status replaced during its reads";
    cover_name[COVER_IRQ] = "irq asserted";
    cover_name[COVER_FAILED_BLOCK] = "block without success";
    cover_name[COVER_LLR_STALL] = "llr input stall";
    cover_name[COVER_ENC_IN_STALL] = "encoder input stall";
    cover_name[COVER_FIRST_BEAT_AFTER_RESET] = "first decoded beat after reset";
    cover_name[COVER_ENGINE_BEAT] = "engine output beat";
    cover_name[COVER_ENC_FRAMING] = "encoder framing case";
    cover_name[COVER_ENABLE_READ] = "STAT_ENABLE_LO read while the engines run";
    cover_name[COVER_ROW_SHORT] = "shortened rows decoded";
    cover_name[COVER_COL_SHORT] = "shortened columns decoded";
    cover_name[COVER_ROW_ODD] = "odd word count of a row decoded";
    cover_name[COVER_COL_ODD] = "odd word count of a column decoded";
    cover_name[COVER_HALF_ROW_GROUP] = "half-empty last group, row half-iteration";
    cover_name[COVER_HALF_COL_GROUP] = "half-empty last group, column half-iteration";
    cover_name[COVER_REFUSED_SHORTENING] = "push refused, shortening out of range";
    cover_name[COVER_REFUSED_STRIDE] = "push refused, stride not coprime with the rows";
    cover_name[COVER_SIZE_CHANGE] = "block size change between back-to-back blocks";
    cover_name[COVER_RET_FRAME] = "return frame sent";
    cover_name[COVER_RET_LIMIT+0] = "return frame after a half-iteration limit of 0";
    cover_name[COVER_RET_LIMIT+1] = "return frame after a half-iteration limit of 1";
    cover_name[COVER_RET_LIMIT+2] = "return frame after a half-iteration limit of 2";
    cover_name[COVER_RET_LIMIT+3] = "return frame after a half-iteration limit of 8";
    cover_name[COVER_RET_ODD] = "return frame with odd word counts in both dimensions";
    cover_name[COVER_RET_STALL] = "return output stall";
    cover_name[COVER_RET_RESET_MID] = "reset in mid-frame, return output";
    cover_name[COVER_RET_SUCCESS] = "success with the return enabled, no frame";
    cover_name[COVER_RET_BACK_TO_BACK] = "return frames back to back";
    cover_name[COVER_RET_AFTER_RESET] = "return output ready in the first cycle after reset";
    cover_name[COVER_RET_DECODER_STALL] = "llr input stalled behind a held return output";
    cover_name[COVER_HINT_MATCHED] = "hint list applied to its block";
    cover_name[COVER_HINT_MISMATCH] = "hint header of another tag";
    cover_name[COVER_HINT_COUNT_HIGH] = "hint framing, record count above 8";
    cover_name[COVER_HINT_EARLY_TLAST] = "hint framing, early tlast";
    cover_name[COVER_HINT_MISSING_TLAST] = "hint framing, missing tlast";
    cover_name[COVER_HINT_CUT] = "hint framing, list cut by a header";
    cover_name[COVER_HINT_DROPPED] = "hint beat dropped while seeking a header";
    cover_name[COVER_HINT_OVERLOAD] = "erasure overload caused by hints";
    cover_name[COVER_HINT_TRACKS_32] = "hints with a track count of 32";
    cover_name[COVER_HINT_LLR_STALL] = "llr input stalled by a held hint list";
    cover_name[COVER_HINT_RESET_MID] = "reset in mid-list, hint input";
    cover_name[COVER_HINT_BACK_TO_BACK] = "block with hints right behind one without";
    cover_name[COVER_HINT_AFTER_RESET] = "hint beat offered in the first cycle after reset";
    cover_name[COVER_HINT_STALL] = "hint input stall";
  end

  // The counters move in the driver tasks at a rising edge, so their change
  // is held from the falling edge for one cycle, where every simulator
  // samples it.
  always @(negedge clk) begin
    counter_moved[0]   <= dec_full_refusals != refusals_seen[0];
    counter_moved[1]   <= enc_full_refusals != refusals_seen[1];
    counter_moved[2]   <= invalid_refusals != refusals_seen[2];
    counter_moved[3]   <= races_reached != races_reached_seen;
    counter_moved[4]   <= shortening_refusals != refusals_seen[3];
    counter_moved[5]   <= stride_refusals != refusals_seen[4];
    refusals_seen[3]   <= shortening_refusals;
    refusals_seen[4]   <= stride_refusals;
    refusals_seen[0]   <= dec_full_refusals;
    refusals_seen[1]   <= enc_full_refusals;
    refusals_seen[2]   <= invalid_refusals;
    races_reached_seen <= races_reached;
  end

  always @(posedge clk) begin
    if (!tb_rst_n) first_dec_beat_after_reset <= reset_taken;
    else if (m_dec_tvalid && m_dec_tready) first_dec_beat_after_reset <= 1'b0;
    for (int unsigned i = 0; i < NUM_COVERS; i++) begin
      if (cover_hit[i]) cover_count[i] <= cover_count[i] + 1;
    end
  end

  task automatic cover_summary();
    int unsigned hit;
    hit = 0;
    for (int unsigned i = 0; i < NUM_COVERS; i++) begin
      $display("cover %0d %s: %0d", i, cover_name[i], cover_count[i]);
      if (cover_count[i] != 0) hit++;
    end
    $display("cover: %0d of %0d points hit in %s", hit, NUM_COVERS, test_name);
  endtask
  // protocol checks at the ports
  tb_axis_check #(
      .DATA_W(AXIS_IN_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b0),
      .NAME("s_llr")
  ) u_llr_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(s_llr_tvalid),
      .tready(s_llr_tready),
      .tdata(s_llr_tdata),
      .tuser(s_llr_tuser),
      .tlast(s_llr_tlast),
      .errors(stream_errors[0])
  );

  tb_axis_check #(
      .DATA_W(AXIS_OUT_W),
      .USER_W(OUT_USER_W),
      .DUT_DRIVES_VALID(1'b1),
      .NAME("m_dec")
  ) u_dec_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(m_dec_tvalid),
      .tready(m_dec_tready),
      .tdata(m_dec_tdata),
      .tuser(m_dec_tuser),
      .tlast(m_dec_tlast),
      .errors(stream_errors[1])
  );

  tb_axis_check #(
      .DATA_W(AXIS_OUT_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b0),
      .NAME("s_enc")
  ) u_enc_in_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(s_enc_tvalid),
      .tready(s_enc_tready),
      .tdata(s_enc_tdata),
      .tuser(s_enc_tuser),
      .tlast(s_enc_tlast),
      .errors(stream_errors[2])
  );

  tb_axis_check #(
      .DATA_W(AXIS_OUT_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b1),
      .NAME("m_enc")
  ) u_enc_out_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(m_enc_tvalid),
      .tready(m_enc_tready),
      .tdata(m_enc_tdata),
      .tuser(m_enc_tuser),
      .tlast(m_enc_tlast),
      .errors(stream_errors[3])
  );

  tb_axis_check #(
      .DATA_W(RET_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b1),
      .NAME("m_ret")
  ) u_ret_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(m_ret_tvalid),
      .tready(m_ret_tready),
      .tdata(m_ret_tdata),
      .tuser(m_ret_tuser),
      .tlast(m_ret_tlast),
      .errors(stream_errors[4])
  );

  tb_axis_check #(
      .DATA_W(AXIS_HINT_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b0),
      .NAME("s_hint")
  ) u_hint_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(s_hint_tvalid),
      .tready(s_hint_tready),
      .tdata(s_hint_tdata),
      .tuser(s_hint_tuser),
      .tlast(s_hint_tlast),
      .errors(stream_errors[5])
  );

  property apb_closed;
    @(posedge clk) ports_closed && started |-> !pready;
  endproperty

  property apb_known_read;
    @(posedge clk) disable iff (!tb_rst_n) psel && penable && pready |-> !$isunknown(
        {prdata, pslverr}
    );
  endproperty

  property irq_known;
    @(posedge clk) disable iff (!tb_rst_n) !$isunknown(
        irq
    );
  endproperty

  property engine_valid_known;
    @(posedge clk) disable iff (!tb_rst_n) !$isunknown(
        u_dut.engine_out_valid
    );
  endproperty

  assert property (apb_closed)
  else begin
    $display("error: pready high while the port must be closed");
    assert_errors++;
  end

  assert property (apb_known_read)
  else begin
    $display("error: prdata or pslverr unknown");
    assert_errors++;
  end

  assert property (irq_known)
  else begin
    $display("error: irq unknown");
    assert_errors++;
  end

  assert property (engine_valid_known)
  else begin
    $display("error: engine_out_valid unknown");
    assert_errors++;
  end

  // cycles between the first data beats of the measured blocks
  function automatic logic throughput_met();
    int unsigned first;
    int unsigned count;
    int unsigned average;
    int unsigned longest;
    first = plan[PLAN_MEASURE_FIRST];
    count = plan[PLAN_MEASURE_COUNT];
    if (out_block < first + count) begin
      $display("throughput: only %0d of %0d blocks left, no figure", out_block, first + count);
      return 1'b0;
    end
    average = (first_beat_cycle[first+count-1] - first_beat_cycle[first]) / (count - 1);
    longest = 0;
    for (int unsigned b = first + 1; b < first + count; b++) begin
      if (first_beat_cycle[b] - first_beat_cycle[b-1] > longest) begin
        longest = first_beat_cycle[b] - first_beat_cycle[b-1];
      end
    end
    $display("throughput: %0d cycles per block over blocks %0d to %0d, longest %0d, target %0d",
             average, first, first + count - 1, longest, plan[PLAN_BLOCK_BUDGET]);
    return average <= plan[PLAN_BLOCK_BUDGET];
  endfunction

  // cycles per block of each rate group, beside the model's figures
  function automatic logic rate_table();
    logic measured;
    measured = 1'b1;
    $display("rate: code row x column, shortening in units of 8, p, user bits, cycles per block, MB/s at 425 MHz, schedule estimate, model enable count");
    for (int unsigned g = 0; g < num_rate_groups; g++) begin
      int unsigned first;
      int unsigned count;
      int unsigned cycles;
      int unsigned bits;
      logic [159:0] words;
      first = int'(rate_rows[g][15:0]);
      count = int'(rate_rows[g][31:16]);
      bits = int'(rate_rows[g][63:32]);
      words = dec_desc[first];
      if (out_block < first + count || count < 2) begin
        $display("rate: group %0d has only %0d of %0d blocks, no figure", g, out_block, first + count);
        measured = 1'b0;
        continue;
      end
      cycles = (first_beat_cycle[first+count-1] - first_beat_cycle[first]) / (count - 1);
      $display("rate: (%0d,%0d) x (%0d,%0d) short %0d x %0d p %0d: %0d bits, %0d cycles, %0.1f MB/s, estimate %0d, enable %0d",
               line_n(code_e'(words[1:0]), short_t'(words[24:20])),
               line_k(code_e'(words[1:0]), short_t'(words[24:20])),
               line_n(code_e'(words[3:2]), short_t'(words[29:25])),
               line_k(code_e'(words[3:2]), short_t'(words[29:25])), words[24:20], words[29:25],
               words[10:8], bits, cycles, real'(bits) * 425.0 / (8.0 * real'(cycles)),
               rate_rows[g][95:64], dec_out[status_start(first)+2][31:0]);
    end
    return measured;
  endfunction

  // enable counts of the power test against the model
  function automatic logic power_matched();
    real ratio;
    if (out_block < num_dec_blocks) return 1'b0;
    ratio = real'(power_enable_rtl) / real'(baseline_enable_rtl);
    $display("power: %0d engine enable cycles against %0d for the baseline, ratio %0.4f",
             power_enable_rtl, baseline_enable_rtl, ratio);
    return power_enable_rtl == longint'(plan[PLAN_POWER_ENABLE]) &&
        baseline_enable_rtl == longint'(plan[PLAN_BASELINE_ENABLE]);
  endfunction

  // end of test and watchdog
  always @(posedge clk) begin
    int unsigned all_errors;
    int unsigned all_checks;
    all_errors = apb_errors + out_errors + engine_errors + enc_errors + irq_errors +
        assert_errors + queue_errors + stream_errors[0] + stream_errors[1] + stream_errors[2] +
        stream_errors[3] + stream_errors[4] + stream_errors[5] + ret_errors + loop_errors +
        hint_errors;
    all_checks = apb_checks + out_checks + engine_checks + enc_checks + irq_checks + ret_checks +
        hint_checks;
    if (all_errors > max_errors) begin
      cover_summary();
      fail_now($sformatf("%0d errors, stopped early", all_errors));
    end
    if (cycle > watchdog_cycles) begin
      if (plan[PLAN_MEASURE_FIRST] != NONE) void'(throughput_met());
      $display("watchdog: llr beat %0d, %0d decoder and %0d encoder descriptors pushed, hint beat %0d of limit %0d",
               llr_pointer, dec_pushed, enc_pushed, hint_pointer, hint_limit);
      cover_summary();
      fail_now($sformatf(
               "watchdog at cycle %0d: %0d of %0d decoded beats, %0d of %0d engine beats, %0d of %0d encoder beats, %0d of %0d return beats, %0d of %0d hint beats",
               cycle,
               out_pointer,
               num_out,
               engine_pointer,
               num_engine,
               enc_out_pointer,
               num_enc_out,
               ret_pointer,
               num_ret,
               hint_pointer,
               num_hint
               ));
    end
    if (finished) begin
      if (plan[PLAN_MEASURE_FIRST] != NONE) begin
        all_checks++;
        if (!throughput_met()) begin
          $display("error: throughput target missed");
          all_errors++;
        end
      end
      if (num_rate_groups != 0) begin
        all_checks++;
        if (!rate_table()) begin
          $display("error: cycles per block not measured for every rate group");
          all_errors++;
        end
      end
      if (power_blocks != 0) begin
        all_checks++;
        if (!power_matched()) begin
          $display("error: enable counts differ from the model's %0d and %0d",
                   plan[PLAN_POWER_ENABLE], plan[PLAN_BASELINE_ENABLE]);
          all_errors++;
        end
      end
      if (reset_index != num_resets) begin
        $display("error: %0d of %0d resets taken", reset_index, num_resets);
        all_errors++;
      end
      if (races_done != shadow_races) begin
        $display("error: %0d of %0d last status races run", races_done, shadow_races);
        all_errors++;
      end
      if (framing_seen != framing_expected()) begin
        $display("error: %0d of %0d encoder framing cases seen", framing_seen, framing_expected());
        all_errors++;
      end
      if (full_pushes_done != full_pushes) begin
        $display("error: %0d of %0d pushes to a full queue made", full_pushes_done, full_pushes);
        all_errors++;
      end
      if (enable_reads_done != enable_reads) begin
        $display("error: %0d of %0d enable counter reads made while decoding", enable_reads_done,
                 enable_reads);
        all_errors++;
      end
      if (percent_period != 0 || read_period != 0 || full_pushes != 0) begin
        $display(
            "%s: %0d random register accesses, %0d pushes to a full queue, %0d delayed encoder pushes",
            test_name, random_reads_done, full_pushes_done, delayed_pushes);
      end
      cover_summary();
      if (plan[PLAN_RET_LOOP][0]) begin
        $display("%s: %0d beats of later rounds formed from return frames", test_name, loop_beats);
        if (loop_beats == 0) begin
          $display("error: no round of the loop was formed");
          all_errors++;
        end
      end
      if (ret_hold_frame != NONE && !ret_hold_done) begin
        $display("error: the return output was never held");
        all_errors++;
      end
      if (dec_holds_done != dec_holds) begin
        $display("error: %0d of %0d decoded output holds made", dec_holds_done, dec_holds);
        all_errors++;
      end
      if (hint_holds_checked != hint_holds_expected()) begin
        $display("error: %0d of %0d held hint lists checked", hint_holds_checked,
                 hint_holds_expected());
        all_errors++;
      end
      if (hint_bounds_expected() != 0) begin
        $display("%s: %0d of %0d first llr beats checked against the last beat of their list, %0d needed",
                 test_name, hint_bound_checks, hint_bounds_expected(),
                 plan[PLAN_HINT_BOUND_MIN] > 1 ? plan[PLAN_HINT_BOUND_MIN] : 1);
        if (hint_bound_checks == 0) begin
          $display("error: no block with hints found a free buffer, the bound was never checked");
          all_errors++;
        end else if (hint_bound_checks < plan[PLAN_HINT_BOUND_MIN]) begin
          $display("error: %0d first llr beats checked against the last beat of their list, the test needs %0d",
                   hint_bound_checks, plan[PLAN_HINT_BOUND_MIN]);
          all_errors++;
        end
      end
      if (num_hint_pairs != 0) begin
        all_checks++;
        if (!hint_timing_met()) begin
          $display("error: a block with hints loads in another number of cycles than without them");
          all_errors++;
        end
      end
      if (hint_pointer != plan[PLAN_HINT_FINAL] && !hint_dropped_after_reset(plan[PLAN_HINT_FINAL])) begin
        $display("error: %0d hint beats taken at the end, the model takes %0d", hint_pointer,
                 plan[PLAN_HINT_FINAL]);
        all_errors++;
      end
      $display("%s: %0d checks, %0d decoded beats, %0d engine beats, %0d encoder beats, %0d return beats, %0d hint beats, %0d cycles",
               test_name, all_checks, out_pointer, engine_pointer, enc_out_pointer, ret_pointer,
               hint_pointer, cycle);
      if (all_errors == 0 && all_checks != 0) begin
        $display("TEST PASSED %s", test_name);
        $finish;
      end else begin
        fail_now($sformatf("%0d errors", all_errors));
      end
    end
  end

endmodule
