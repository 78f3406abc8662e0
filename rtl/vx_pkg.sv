package vx_pkg;

  // sizes
  localparam int unsigned NUM_ENGINES = 16;
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned LANES = 8;
  localparam int unsigned REGION_VALUES = NUM_ENGINES * LANES;
  localparam int unsigned MAX_N = 256;
  localparam int unsigned POS_W = 8;
  localparam int unsigned COUNT_W = POS_W + 1;
  localparam int unsigned BANK_ADDR_W = 9;
  localparam int unsigned BANK_DEPTH = 1 << BANK_ADDR_W;
  localparam int unsigned NUM_BUFFERS = 3;
  localparam int unsigned NUM_EXT_COPIES = 2;
  localparam int unsigned BLOCK_POS_W = 2 * POS_W;
  localparam int unsigned BLOCK_COUNT_W = BLOCK_POS_W + 1;

  // soft values and metrics
  localparam int unsigned LLR_W = 6;
  localparam int signed LLR_MAX = 31;
  localparam int unsigned REL_W = 5;
  localparam int unsigned METRIC_W = 8;
  localparam int unsigned IN_LANE_W = 8;
  localparam int unsigned IN_SOFT_W = 7;

  // chase decoding
  localparam int unsigned MAX_LRP = 5;
  localparam int unsigned P_W = 3;
  localparam int unsigned MIN_P = 3;
  localparam int unsigned MAX_PATTERNS = 1 << MAX_LRP;
  localparam int unsigned PATTERN_W = MAX_LRP;
  localparam int unsigned MAX_CHANGED = 8;
  localparam int unsigned MAX_HALF_ITERS = 8;
  localparam int unsigned HALF_ITER_W = 4;
  localparam int unsigned SCALE_W = 4;
  localparam int unsigned SCALE_TABLE_W = MAX_HALF_ITERS * SCALE_W;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned REDUCE_THRESHOLD_W = 10;

  // shortening of a component code, in units of eight positions
  localparam int unsigned SHORT_W = 5;
  localparam int unsigned SHORT_UNIT = LANES;

  // every engine stage stays enabled this many cycles past its slot for each line
  localparam int unsigned ENGINE_STAGE_TAIL = 16;
  localparam int unsigned ENGINE_OUT_DELAY = 4;
  localparam int unsigned ARRAY_READ_LATENCY = 5;
  localparam int unsigned ARRAY_UNLOAD_LATENCY = 4;
  localparam int unsigned ARRAY_RETURN_LATENCY = ARRAY_UNLOAD_LATENCY;

  // the sum of a return pass request is written this many cycles after it
  localparam int unsigned ARRAY_PASS_LATENCY = ARRAY_READ_LATENCY + 2;

  // descriptors, status and queues
  localparam int unsigned TAG_W = 16;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_LEVEL_W = 3;
  localparam int unsigned ENABLE_COUNT_W = 64;
  localparam int unsigned BLOCK_ENABLE_W = 32;
  localparam int unsigned STATUS_BEATS = 12;
  localparam int unsigned AXIS_OUT_W = 64;
  localparam int unsigned AXIS_IN_W = NUM_BANKS * IN_LANE_W;
  localparam int unsigned AXIS_RET_W = AXIS_IN_W;
  localparam int unsigned OUT_USER_W = 2;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // servo hint input
  localparam int unsigned AXIS_HINT_W = 64;
  localparam int unsigned MAX_TRACKS = 32;
  localparam int unsigned TRACK_W = $clog2(MAX_TRACKS);
  localparam int unsigned HINT_RECORDS = 8;
  localparam int unsigned HINT_COUNT_W = 4;
  localparam int unsigned HINT_L_W = BLOCK_POS_W;

  // third code dimension
  localparam int unsigned MAX_PLANES = 64;
  localparam int unsigned PLANE_W = $clog2(MAX_PLANES);
  localparam int unsigned MAX_3D_N = 64;
  localparam int unsigned BLOCK_POSITIONS = 1 << BLOCK_POS_W;
  localparam int unsigned MAX_FLAT_ROWS = BLOCK_POSITIONS / (MAX_3D_N / 2);
  localparam int unsigned FLAT_ROW_W = $clog2(MAX_FLAT_ROWS);
  localparam int unsigned LINE_COUNT_W = FLAT_ROW_W + 1;
  localparam int unsigned PLANE_STEP_W = 3;
  localparam int unsigned STATUS_BEATS_2D = 11;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [REL_W-1:0] rel_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [SHORT_W-1:0] short_t;
  typedef logic [PLANE_W-1:0] plane_t;
  typedef logic [FLAT_ROW_W-1:0] flat_row_t;
  typedef logic [LINE_COUNT_W-1:0] line_count_t;

  typedef enum logic [1:0] {
    CODE_N64 = 2'd0,
    CODE_N128 = 2'd1,
    CODE_N256 = 2'd2,
    CODE_RESERVED = 2'd3
  } code_e;

  // dimension of a half-iteration or of a region
  typedef enum logic [1:0] {
    DIM_ROW = 2'd0,
    DIM_COLUMN = 2'd1,
    DIM_DEPTH = 2'd2
  } dim_e;

  // design configuration
  typedef struct packed {
    int unsigned num_engines;
    int unsigned queue_depth;
    int unsigned bank_addr_w;
    int unsigned max_n;
    int unsigned out_fifo_depth;
  } vx_cfg_t;

  localparam vx_cfg_t VX_CFG = '{
      num_engines: NUM_ENGINES,
      queue_depth: QUEUE_DEPTH,
      bank_addr_w: BANK_ADDR_W,
      max_n: MAX_N,
      out_fifo_depth: 16
  };

  // decoder descriptor, as staged in DEC_DESC0..DEC_DESC4 and DEC_ROW_MAP0..DEC_ROW_MAP7
  // The register block reduces stride and offset modulo n_c' on push. For a
  // 3D block the plane fields hold their quotients by n_c', so that a flat
  // row steps as a plane and a row with one carry.
  typedef struct packed {
    logic depth_en;
    code_e depth_code;
    short_t depth_short;
    logic [PLANE_STEP_W-1:0] offset_planes;
    logic [PLANE_STEP_W-1:0] stride_planes;
    logic [MAX_N-1:0] row_map;
    logic row_only;
    logic [TRACK_W-1:0] tracks_minus_one;
    logic hint_en;
    logic return_en;
    short_t col_short;
    short_t row_short;
    logic [SCALE_TABLE_W-1:0] beta_table;
    logic [SCALE_TABLE_W-1:0] alpha_table;
    logic [REL_W-1:0] skip_threshold;
    logic [REDUCE_THRESHOLD_W-1:0] reduce_threshold;
    tag_t tag;
    logic [POS_W-1:0] offset;
    logic [POS_W-1:0] stride;
    logic reduce_en;
    logic skip_en;
    logic early_term_en;
    logic [P_W-1:0] reduced_p;
    logic [P_W-1:0] p;
    logic [HALF_ITER_W-1:0] max_half_iters;
    code_e col_code;
    code_e row_code;
  } dec_desc_t;

  // encoder descriptor, as staged in ENC_DESC0..ENC_DESC1
  typedef struct packed {
    logic depth_en;
    code_e depth_code;
    short_t depth_short;
    logic [PLANE_STEP_W-1:0] offset_planes;
    logic [PLANE_STEP_W-1:0] stride_planes;
    short_t col_short;
    short_t row_short;
    tag_t tag;
    logic [POS_W-1:0] offset;
    logic [POS_W-1:0] stride;
    code_e col_code;
    code_e row_code;
  } enc_desc_t;

  // status record of one decoded block
  // For a 3D block the row and column maps hold the indices that fail in any
  // plane, and the counts count rows (z, r), columns (z, c) and depth lines.
  typedef struct packed {
    logic depth;
    logic [MAX_PLANES-1:0] fail_plane_map;
    line_count_t fail_depth_count;
    logic [MAX_N-1:0] fail_col_map;
    logic [MAX_N-1:0] fail_row_map;
    logic rows_valid;
    logic row_only;
    logic [BLOCK_COUNT_W-1:0] hinted_count;
    logic hint_mismatch;
    logic hint_framing;
    logic [BLOCK_ENABLE_W-1:0] enable_cycles;
    line_count_t fail_col_count;
    line_count_t fail_row_count;
    logic [BLOCK_COUNT_W-1:0] erasure_count;
    logic [BLOCK_COUNT_W-1:0] corrected_bits;
    logic return_frame;
    logic framing_error;
    logic erasure_overload;
    logic success;
    logic [HALF_ITER_W-1:0] half_iters;
    tag_t tag;
  } status_t;

  // settings of one half-iteration, held by the engine for each line
  typedef struct packed {
    short_t shortening;
    code_e code;
    logic [P_W-1:0] p;
    logic skip_en;
    rel_t skip_threshold;
    logic [SCALE_W-1:0] alpha;
    logic [SCALE_W-1:0] beta;
    logic first_half;
  } half_cfg_t;

  // one intake beat of an engine
  typedef struct packed {
    logic [LANES-1:0][LLR_W-1:0] llr;
    logic [LANES-1:0][LLR_W-1:0] ext;
  } engine_in_t;

  // one output beat of an engine
  typedef struct packed {
    logic [LANES-1:0] decision;
    logic [LANES-1:0][LLR_W-1:0] ext;
  } engine_out_t;

  // region of 128 positions, one word of each bank
  //   row: rows 16 group to 16 group + 15 of a plane, word step
  //   column: rows 8 step to 8 step + 7 of a plane, words 2 group and 2 group + 1
  //   depth: planes 8 plane to 8 plane + 7, rows 2 group and 2 group + 1, word step
  // A 2D block has plane 0 and never a depth region.
  typedef struct packed {
    logic depth;
    logic column;
    plane_t plane;
    logic [4:0] group;
    logic [4:0] step;
  } region_t;

  // array requests
  localparam int unsigned BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int unsigned LINE_BEAT_W = 4;

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [NUM_EXT_COPIES-1:0] ext_copies_t;

  // one beat of sixteen positions of a flat row, on the load, unload and
  // return ports. The column code and plane select the plane rotation.
  typedef struct packed {
    logic valid;
    buffer_t buffer;
    code_e row_code;
    short_t row_short;
    code_e col_code;
    short_t col_short;
    plane_t plane;
    flat_row_t row;
    logic [LINE_BEAT_W-1:0] beat;
  } line_req_t;

  // one region of the DECODE buffer, on the read, write and return pass ports
  // Lines names the engines of a row region whose rows take part. Column
  // regions and the return pass set every bit.
  typedef struct packed {
    logic valid;
    region_t region;
    ext_copies_t ext_copies;
    logic [NUM_ENGINES-1:0] lines;
  } region_req_t;

  // block shape of the DECODE buffer, for the region ports
  typedef struct packed {
    logic depth_en;
    code_e depth_code;
    short_t depth_short;
    logic row_only;
    buffer_t buffer;
    code_e row_code;
    short_t row_short;
    code_e col_code;
    short_t col_short;
  } decode_shape_t;

  // one port's access to the stores, as the array decodes it from a request
  typedef struct packed {
    logic valid;
    buffer_t buffer;
    ext_copies_t ext_copies;
    logic [NUM_BANKS-1:0] enable;
    bank_addr_t [NUM_BANKS-1:0] addr;
  } bank_req_t;

  // what the input unit hands over with a loaded buffer
  // For a 3D block the vectors hold projections over the planes (a row or
  // column index that is not a codeword or is dead in any plane), and the
  // load-time verdict is completed by the plane maps and the line counts.
  typedef struct packed {
    logic [MAX_PLANES-1:0] fail_planes;
    logic [MAX_PLANES-1:0] dead_planes;
    line_count_t fail_rows;
    line_count_t fail_cols;
    line_count_t fail_depth;
    line_count_t dead_row_count;
    line_count_t dead_col_count;
    line_count_t dead_depth_count;
    dec_desc_t desc;
    logic hint_framing;
    logic hint_mismatch;
    logic [BLOCK_COUNT_W-1:0] hinted_count;
    logic framing_error;
    logic erasure_overload;
    logic [BLOCK_COUNT_W-1:0] erasure_count;
    logic [MAX_N-1:0] row_valid;
    logic [MAX_N-1:0] col_valid;
    logic [MAX_N-1:0] dead_rows;
    logic [MAX_N-1:0] dead_cols;
  } load_info_t;

  // beats of a hint list, a header marked by tuser and then its records
  typedef struct packed {
    logic [AXIS_HINT_W-TAG_W-HINT_COUNT_W-1:0] unused;
    logic [HINT_COUNT_W-1:0] count;
    tag_t tag;
  } hint_header_t;

  typedef struct packed {
    logic [HINT_L_W-1:0]   last;
    logic [HINT_L_W-1:0]   first;
    logic [MAX_TRACKS-1:0] tracks;
  } hint_record_t;

  // syndromes and parity of a hard line
  typedef struct packed {
    logic [7:0] s1;
    logic [7:0] s3;
    logic parity;
    logic ext_bit;
  } syndrome_t;

  // result of one test pattern
  typedef struct packed {
    logic [PATTERN_W-1:0] index;
    logic last;
    logic ok;
    logic [1:0] corr_valid;
    logic [1:0][POS_W-1:0] corr_pos;
    logic ext_changed;
  } pattern_result_t;

  // per-line report of an engine
  typedef struct packed {
    logic codeword;
    logic skip_eligible;
    logic skipped;
    logic [COUNT_W-1:0] diff_count;
  } line_report_t;

  // one access of a 16-bank store
  typedef struct packed {
    logic [NUM_BANKS-1:0] enable;
    logic write;
    logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] addr;
    logic [NUM_BANKS-1:0][LANES*LLR_W-1:0] wdata;
  } soft_req_t;

  typedef struct packed {logic [NUM_BANKS-1:0][LANES*LLR_W-1:0] rdata;} soft_rsp_t;

  typedef struct packed {
    logic [NUM_BANKS-1:0] enable;
    logic write;
    logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] addr;
    logic [NUM_BANKS-1:0][LANES-1:0] wdata;
  } bit_req_t;

  typedef struct packed {logic [NUM_BANKS-1:0][LANES-1:0] rdata;} bit_rsp_t;

  // status record as sent on the decoded output and read over apb
  typedef logic [STATUS_BEATS-1:0][AXIS_OUT_W-1:0] status_beats_t;

  function automatic status_beats_t status_beats(status_t status);
    localparam int unsigned MapBeats = MAX_N / AXIS_OUT_W;
    status_beats_t beats;
    beats = '0;
    beats[0][15:0] = status.tag;
    beats[0][19:16] = status.half_iters;
    beats[0][20] = status.success;
    beats[0][21] = status.erasure_overload;
    beats[0][22] = status.framing_error;
    beats[0][23] = status.return_frame;
    beats[0][24] = status.hint_framing;
    beats[0][25] = status.hint_mismatch;
    beats[0][26] = status.row_only;
    beats[0][27] = status.rows_valid;
    beats[0][28] = status.depth;
    beats[0][48:32] = status.corrected_bits;
    beats[1][16:0] = status.erasure_count;
    beats[1][31:20] = status.fail_depth_count;
    beats[1][43:32] = status.fail_row_count;
    beats[1][59:48] = status.fail_col_count;
    beats[2][31:0] = status.enable_cycles;
    beats[2][48:32] = status.hinted_count;
    for (int unsigned b = 0; b < MapBeats; b++) begin
      beats[3+b] = status.fail_row_map[AXIS_OUT_W*b+:AXIS_OUT_W];
      beats[3+MapBeats+b] = status.fail_col_map[AXIS_OUT_W*b+:AXIS_OUT_W];
    end
    beats[STATUS_BEATS_2D] = status.fail_plane_map;
    return beats;
  endfunction

  // number of status beats a block sends
  function automatic int unsigned status_beat_count(logic depth);
    return depth ? STATUS_BEATS : STATUS_BEATS_2D;
  endfunction

  // code tables
  function automatic int unsigned code_n(code_e code);
    case (code)
      CODE_N64:  return 64;
      CODE_N128: return 128;
      default:   return 256;
    endcase
  endfunction

  function automatic int unsigned code_k(code_e code);
    case (code)
      CODE_N64:  return 57;
      CODE_N128: return 120;
      default:   return 239;
    endcase
  endfunction

  function automatic int unsigned code_m(code_e code);
    case (code)
      CODE_N64:  return 6;
      CODE_N128: return 7;
      default:   return 8;
    endcase
  endfunction

  function automatic int unsigned code_t(code_e code);
    return (code == CODE_N256) ? 2 : 1;
  endfunction

  function automatic int unsigned code_d(code_e code);
    return (code == CODE_N256) ? 6 : 4;
  endfunction

  // shortened line: the first s data positions of the parent code are dropped
  function automatic int unsigned short_max(code_e code);
    return code_n(code) / (2 * SHORT_UNIT);
  endfunction

  function automatic int unsigned line_n(code_e code, short_t shortening);
    return code_n(code) - SHORT_UNIT * int'(shortening);
  endfunction

  function automatic int unsigned line_k(code_e code, short_t shortening);
    return code_k(code) - SHORT_UNIT * int'(shortening);
  endfunction

  function automatic int unsigned line_words(code_e code, short_t shortening);
    return line_n(code, shortening) >> $clog2(LANES);
  endfunction

  function automatic int unsigned slot_cycles(code_e code, short_t shortening, logic [P_W-1:0] p);
    int unsigned beats;
    int unsigned patterns;
    beats = line_words(code, shortening);
    patterns = 1 << p;
    return (beats > patterns) ? beats : patterns;
  endfunction

  // first output beat of a line, counted from its line start at the engine
  // port, of which the first cycle is the engine's intake register
  function automatic int unsigned engine_latency(int unsigned slot);
    return 1 + 3 * (slot + ENGINE_STAGE_TAIL) + ENGINE_OUT_DELAY;
  endfunction

  // field polynomial without the leading term
  function automatic logic [7:0] gf_poly(int unsigned m);
    case (m)
      6: return 8'h03;
      7: return 8'h09;
      default: return 8'h1d;
    endcase
  endfunction

  function automatic logic [7:0] gf_mask(int unsigned m);
    return 8'((1 << m) - 1);
  endfunction

  function automatic logic [7:0] gf_mul_x(logic [7:0] a, int unsigned m);
    logic [7:0] shifted;
    shifted = (a << 1) & gf_mask(m);
    return a[m-1] ? (shifted ^ gf_poly(m)) : shifted;
  endfunction

  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b, int unsigned m);
    logic [7:0] product;
    logic [7:0] term;
    product = '0;
    term = a & gf_mask(m);
    for (int unsigned i = 0; i < m; i++) begin
      if (b[i]) begin
        product = product ^ term;
      end
      term = gf_mul_x(term, m);
    end
    return product;
  endfunction

  function automatic logic [7:0] gf_alpha_pow(int unsigned exponent, int unsigned m);
    logic [7:0] value;
    int unsigned reduced;
    reduced = exponent % ((1 << m) - 1);
    value   = 8'd1;
    for (int unsigned i = 0; i < reduced; i++) begin
      value = gf_mul_x(value, m);
    end
    return value;
  endfunction

  // field element of a line position below n'-1
  function automatic logic [7:0] pos_element(int unsigned pos, code_e code, short_t shortening);
    return gf_alpha_pow(line_n(code, shortening) - 2 - pos, code_m(code));
  endfunction

  function automatic logic [7:0] pos_element_cubed(int unsigned pos, code_e code,
                                                   short_t shortening);
    return gf_alpha_pow(3 * (line_n(code, shortening) - 2 - pos), code_m(code));
  endfunction

  // bank and address of word j of row r
  function automatic logic [3:0] word_bank(int unsigned row, int unsigned segment);
    return 4'((row + 8 * segment) % NUM_BANKS);
  endfunction

  function automatic bank_addr_t word_addr(int unsigned row, int unsigned segment, code_e row_code,
                                           short_t row_short);
    return bank_addr_t'((row / NUM_BANKS) * line_words(row_code, row_short) + segment);
  endfunction

  // dimension of half-iteration h: rows and columns in turn, or rows,
  // columns and depth lines in turn for a 3D block
  function automatic dim_e half_dim(logic [HALF_ITER_W-1:0] half_index, logic depth_en);
    if (!depth_en) begin
      return half_index[0] ? DIM_COLUMN : DIM_ROW;
    end
    return dim_e'(int'(half_index) % 3);
  endfunction

  // plane rotation psi(z): 2z, or 2 (z div 2) when a 16-row group of flat rows
  // can span planes 2k and 2k+1 (n_c' an odd multiple of 8), modulo 16
  function automatic logic [3:0] plane_rotation(plane_t plane, code_e col_code, short_t col_short);
    if (line_words(col_code, col_short) % 2 == 1) begin
      return 4'({plane[PLANE_W-1:1], 1'b0});
    end
    return 4'({plane, 1'b0});
  endfunction

  // bank of word j of row r of plane z, at flat row R = z n_c' + r
  function automatic logic [3:0] flat_word_bank(int unsigned flat_row, int unsigned segment,
                                                logic [3:0] rotation);
    return 4'((flat_row + 8 * segment + int'(rotation)) % NUM_BANKS);
  endfunction

  function automatic llr_t sat_llr(logic signed [9:0] value);
    logic signed [9:0] limit;
    limit = 10'(LLR_MAX);
    if (value > limit) begin
      return llr_t'(limit);
    end
    if (value < -limit) begin
      return llr_t'(-limit);
    end
    return llr_t'(value);
  endfunction

  // groups of one line per engine, as the scheduler and the controller step through them
  localparam int unsigned LINE_GROUPS = MAX_N / NUM_ENGINES;
  localparam int unsigned LINE_GROUP_W = $clog2(LINE_GROUPS);

  function automatic logic [LINE_GROUP_W-1:0] lowest_line_group(logic [LINE_GROUPS-1:0] groups);
    logic [LINE_GROUP_W-1:0] group;
    group = '0;
    for (int g = LINE_GROUPS - 1; g >= 0; g--) begin
      if (groups[g]) begin
        group = LINE_GROUP_W'(g);
      end
    end
    return group;
  endfunction

  // lowest group above the given one that holds a line, or the one after it
  function automatic logic [LINE_GROUP_W-1:0] next_line_group(logic [LINE_GROUPS-1:0] groups,
                                                              logic [LINE_GROUP_W-1:0] group);
    logic [LINE_GROUP_W-1:0] next;
    next = group + 1'b1;
    for (int g = LINE_GROUPS - 1; g >= 0; g--) begin
      if (groups[g] && LINE_GROUP_W'(g) > group) begin
        next = LINE_GROUP_W'(g);
      end
    end
    return next;
  endfunction

endpackage
