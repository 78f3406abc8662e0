  // The vector writer packs every vector file and descriptor from a table of
  // the same fields, so a change to those records must be made there too.

  // decoder descriptor registers
  typedef struct packed {
    logic row_only;
    logic hint_en;
    short_t col_short;
    short_t row_short;
    logic return_en;
    logic reduce_en;
    logic skip_en;
    logic early_term_en;
    logic reserved_15;
    logic [P_W-1:0] reduced_p;
    logic reserved_11;
    logic [P_W-1:0] p;
    logic [HALF_ITER_W-1:0] max_half_iters;
    code_e col_code;
    code_e row_code;
  } dec_desc0_t;

  typedef struct packed {
    tag_t tag;
    logic [POS_W-1:0] offset;
    logic [POS_W-1:0] stride;
  } desc_interleave_t;

  // depth code 0 is a 2D block, and code c + 1 is the depth code c of code_e
  typedef struct packed {
    logic [1:0] depth_code;
    logic reserved_29;
    logic [TRACK_W-1:0] tracks_minus_one;
    logic [2:0] reserved_23;
    logic [REL_W-1:0] skip_threshold;
    logic reserved_15;
    short_t depth_short;
    logic [REDUCE_THRESHOLD_W-1:0] reduce_threshold;
  } dec_desc2_t;

  typedef struct packed {
    logic [SCALE_TABLE_W-1:0] desc4;
    logic [SCALE_TABLE_W-1:0] desc3;
    dec_desc2_t desc2;
    desc_interleave_t desc1;
    dec_desc0_t desc0;
  } dec_desc_words_t;

  // encoder descriptor registers
  typedef struct packed {
    logic [1:0] depth_code;
    short_t col_short;
    short_t row_short;
    logic [4:0] reserved_19;
    short_t depth_short;
    logic [5:0] reserved_9;
    code_e col_code;
    code_e row_code;
  } enc_desc0_t;

  typedef struct packed {
    desc_interleave_t desc1;
    enc_desc0_t desc0;
  } enc_desc_words_t;

  // QUEUE_LEVEL
  typedef struct packed {
    logic [20:0] reserved_31;
    logic [QUEUE_LEVEL_W-1:0] enc;
    logic [4:0] reserved_7;
    logic [QUEUE_LEVEL_W-1:0] dec;
  } queue_level_t;

  // status beats 0 to 2
  typedef struct packed {
    logic [14:0] reserved_63;
    logic [BLOCK_COUNT_W-1:0] corrected_bits;
    logic [2:0] reserved_31;
    logic depth;
    logic rows_valid;
    logic row_only;
    logic hint_mismatch;
    logic hint_framing;
    logic return_frame;
    logic framing_error;
    logic erasure_overload;
    logic success;
    logic [HALF_ITER_W-1:0] half_iters;
    tag_t tag;
  } status_beat0_t;

  typedef struct packed {
    logic [14:0] reserved_63;
    logic [BLOCK_COUNT_W-1:0] hinted_count;
    logic [BLOCK_ENABLE_W-1:0] enable_cycles;
  } status_beat2_t;

  // hint header beat
  typedef struct packed {
    logic [43:0] reserved_63;
    logic [HINT_COUNT_W-1:0] records;
    tag_t tag;
  } hint_header_t;

  // llr_in.hex, with the llr beat kinds in kind
  typedef struct packed {
    logic [7:0] kind;
    logic [AXIS_IN_W-1:0] data;
  } llr_record_t;

  // dec_block.hex
  typedef struct packed {
    logic [31:0] engine_count;
    logic [31:0] engine_start;
    logic [31:0] out_count;
    logic [31:0] out_start;
  } dec_block_record_t;

  // dec_out.hex
  typedef struct packed {
    logic reserved_67;
    logic last;
    logic [OUT_USER_W-1:0] user;
    logic [AXIS_OUT_W-1:0] data;
  } dec_out_record_t;

  // engine.hex
  typedef struct packed {
    logic [13:0] reserved_927;
    logic depth;
    logic column;
    logic [NUM_ENGINES-1:0] valid;
    engine_out_t [NUM_ENGINES-1:0] engine;
  } engine_record_t;

  // enc_block.hex
  typedef struct packed {
    logic [31:0] out_count;
    logic [31:0] out_start;
    logic [31:0] in_count;
    logic [31:0] in_start;
  } enc_block_record_t;

  // enc_in.hex, event_beat marking the beat that decides a framing case
  typedef struct packed {
    tag_t event_tag;
    logic reserved_67;
    logic event_beat;
    logic last;
    logic user;
    logic [AXIS_OUT_W-1:0] data;
  } enc_in_record_t;

  // enc_out.hex
  typedef struct packed {
    logic [1:0] reserved_67;
    logic last;
    logic user;
    logic [AXIS_OUT_W-1:0] data;
  } enc_out_record_t;

  // reset.hex
  typedef struct packed {
    logic [31:0] hint_limit;
    logic [31:0] enc_first;
    logic [31:0] dec_first;
    logic [20:0] reserved_63;
    logic drain;
    logic apb;
    logic tail;
    logic [7:0] stream;
    logic [31:0] beat;
  } reset_record_t;

  // ret_block.hex, NONE where the block has no loop link
  typedef struct packed {
    logic [31:0] channel;
    logic [31:0] next_round;
    logic [31:0] count;
    logic [31:0] start;
  } ret_block_record_t;

  // ret_out.hex
  typedef struct packed {
    logic last;
    logic user;
    logic [AXIS_RET_W-1:0] data;
  } ret_out_record_t;

  // dec_hold.hex
  typedef struct packed {
    logic steady;
    logic [31:0] limit;
    logic [31:0] shortest;
  } dec_hold_record_t;

  // hint_in.hex
  typedef struct packed {
    logic [23:0] delay;
    logic [5:0] marks;
    logic last;
    logic user;
    logic [AXIS_HINT_W-1:0] data;
  } hint_in_record_t;

  // hint_block.hex
  typedef struct packed {
    logic [31:0] start;
    logic [31:0] flags;
    logic [31:0] take_end;
  } hint_block_record_t;

  // hint_pair.hex
  typedef struct packed {
    logic [31:0] plain;
    logic [31:0] hinted;
  } hint_pair_record_t;

  // refused.hex, kind 0 for a decoder push and 1 for an encoder push
  typedef struct packed {
    logic [7:0] error;
    logic [3:0] reasons;
    logic [3:0] kind;
    enc_desc_words_t enc;
    dec_desc_words_t dec;
  } refused_record_t;

  // rate.hex
  typedef struct packed {
    logic [31:0] estimate;
    logic [31:0] user_bits;
    logic [15:0] count;
    logic [15:0] first;
  } rate_record_t;

  // enc_push.hex, beat is an llr beat for llr_gate and the encoder beats ahead for early
  typedef struct packed {
    logic early;
    logic llr_gate;
    logic [29:0] beat;
  } enc_push_record_t;
