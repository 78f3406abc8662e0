  localparam int unsigned MAX_LLR = 1703936;
  localparam int unsigned MAX_OUT = 393216;
  localparam int unsigned MAX_ENGINE = 131072;
  localparam int unsigned MAX_BLOCKS = 416;
  localparam int unsigned MAX_ENC = 16384;
  localparam int unsigned MAX_NOISE = 524288;
  localparam int unsigned MAX_RET = 262144;
  localparam int unsigned RET_W = 128;
  localparam int unsigned PLAN_WORDS = 51;
  localparam int unsigned MAX_HINT = 65536;
  localparam int unsigned MAX_HINT_PAIRS = 16;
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
  localparam int unsigned PLAN_POWER_LIMIT = 50;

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
  localparam int unsigned FLAG_ROW_ONLY = 27;
  localparam int unsigned FLAG_ROWS_VALID = 28;
  localparam int unsigned FLAG_NO_DATA = 29;
  localparam int unsigned FLAG_DEAD_ROW = 30;
  localparam int unsigned FLAG_THIRD = 12;
  localparam int unsigned FLAG_DEPTH_SHORT = 13;
  localparam int unsigned FLAG_DEPTH_ODD = 14;
  localparam int unsigned FLAG_DEPTH_LONG = 15;
  localparam int unsigned FLAG_NO_DRAIN = 31;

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
  localparam logic [3:0] REFUSED_DECODER = 4'd0;
  localparam int unsigned REASON_SHORTENING = 0;
  localparam int unsigned REASON_STRIDE = 1;
  localparam int unsigned REASON_ROW_ONLY = 3;

  // row map of a row-only descriptor
  localparam int unsigned ROW_MAP_WORDS = 8;
  localparam int unsigned ROW_MAP_W = ROW_MAP_WORDS * APB_DATA_W;

  // llr beat kinds, KIND_END marking the beat at which the input unit ends a block
  localparam int unsigned KIND_USER = 0;
  localparam int unsigned KIND_LAST = 1;
  localparam int unsigned KIND_END = 2;
  localparam logic [7:0] KIND_RESET = 8'h10;

  // reset table rows
  localparam int unsigned MAX_RESETS = 16;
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
  localparam logic [11:0] ADDR_DEC_ROW_MAP = 12'h0C0;
  localparam logic [11:0] ADDR_LAST_STATUS = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h5658_0105;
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

  // cycles from an encoder framing case to its check
  localparam int unsigned ENC_FRAMING_SETTLE = 4;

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
