module vx_apb_regs #(
    parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ready,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic              [11:0] paddr,
    input  logic              [31:0] pwdata,
    output logic              [31:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    output logic                     irq,
    output logic                     dec_push,
    output vx_pkg::dec_desc_t        dec_push_desc,
    input  logic                     dec_full,
    input  logic              [ 2:0] dec_level,
    output logic                     enc_push,
    output vx_pkg::enc_desc_t        enc_push_desc,
    input  logic                     enc_full,
    input  logic              [ 2:0] enc_level,
    input  logic                     status_sent,
    input  vx_pkg::status_t          sent_status,
    input  logic                     return_done,
    input  logic                     enc_block_sent,
    input  logic                     enc_framing_error,
    input  vx_pkg::tag_t             enc_framing_tag,
    input  logic              [63:0] enable_count
);

  localparam int unsigned WORD_W = 10;
  localparam int unsigned STATUS_WORDS = 2 * vx_pkg::STATUS_BEATS;
  localparam int unsigned ERROR_W = 5;
  localparam int unsigned IRQ_W = 4;
  localparam logic [31:0] ID_VALUE = 32'h5658_0105;
  localparam logic [31:0] COUNTER_MAX = '1;

  // word addresses
  localparam logic [WORD_W-1:0] ADDR_ID = WORD_W'('h000 >> 2);
  localparam logic [WORD_W-1:0] ADDR_CONFIG = WORD_W'('h004 >> 2);
  localparam logic [WORD_W-1:0] ADDR_DEC_DESC0 = WORD_W'('h010 >> 2);
  localparam logic [WORD_W-1:0] ADDR_DEC_DESC1 = WORD_W'('h014 >> 2);
  localparam logic [WORD_W-1:0] ADDR_DEC_DESC2 = WORD_W'('h018 >> 2);
  localparam logic [WORD_W-1:0] ADDR_DEC_DESC3 = WORD_W'('h01C >> 2);
  localparam logic [WORD_W-1:0] ADDR_DEC_DESC4 = WORD_W'('h020 >> 2);
  localparam logic [WORD_W-1:0] ADDR_DEC_PUSH = WORD_W'('h024 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ENC_DESC0 = WORD_W'('h030 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ENC_DESC1 = WORD_W'('h034 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ENC_PUSH = WORD_W'('h038 >> 2);
  localparam logic [WORD_W-1:0] ADDR_QUEUE_LEVEL = WORD_W'('h040 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ERROR = WORD_W'('h044 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ENC_FRAMING_TAG = WORD_W'('h048 >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_STATUS = WORD_W'('h050 >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_ENABLE = WORD_W'('h054 >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_DEC_BLOCKS = WORD_W'('h060 >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_DEC_FAILED = WORD_W'('h064 >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_ENC_BLOCKS = WORD_W'('h068 >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_HALF_ITERS = WORD_W'('h06C >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_CORRECTED = WORD_W'('h070 >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_DEC_FRAMING = WORD_W'('h074 >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_ENABLE_LO = WORD_W'('h078 >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_ENABLE_HI = WORD_W'('h07C >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_RETURNED = WORD_W'('h080 >> 2);
  localparam logic [WORD_W-1:0] ADDR_STAT_HINTED = WORD_W'('h084 >> 2);
  localparam logic [WORD_W-1:0] ADDR_DEC_ROW_MAP0 = WORD_W'('h0C0 >> 2);
  localparam logic [WORD_W-1:0] ADDR_LAST_STATUS0 = WORD_W'('h100 >> 2);

  // ERROR and IRQ_STATUS bits
  localparam int unsigned ERROR_DEC_FULL = 0;
  localparam int unsigned ERROR_DEC_INVALID = 1;
  localparam int unsigned ERROR_ENC_FULL = 2;
  localparam int unsigned ERROR_ENC_INVALID = 3;
  localparam int unsigned ERROR_ENC_FRAMING = 4;
  localparam int unsigned IRQ_DEC_DONE = 0;
  localparam int unsigned IRQ_DEC_FAIL = 1;
  localparam int unsigned IRQ_ENC_DONE = 2;
  localparam int unsigned IRQ_ERROR = 3;

  typedef enum logic [2:0] {
    STAT_DEC_BLOCKS,
    STAT_DEC_FAILED,
    STAT_ENC_BLOCKS,
    STAT_HALF_ITERS,
    STAT_CORRECTED,
    STAT_DEC_FRAMING,
    STAT_RETURNED,
    STAT_HINTED
  } stat_e;

  localparam int unsigned NUM_STATS = 8;

  // read word selects, in the order of the word values
  localparam int unsigned ROW_MAP_WORDS = vx_pkg::MAX_N / 32;
  localparam int unsigned SELECT_ID = 0;
  localparam int unsigned SELECT_CONFIG = 1;
  localparam int unsigned SELECT_DEC_DESC = 2;
  localparam int unsigned SELECT_ROW_MAP = SELECT_DEC_DESC + 5;
  localparam int unsigned SELECT_ENC_DESC = SELECT_ROW_MAP + ROW_MAP_WORDS;
  localparam int unsigned SELECT_ERROR = SELECT_ENC_DESC + 2;
  localparam int unsigned SELECT_ENC_FRAMING_TAG = SELECT_ERROR + 1;
  localparam int unsigned SELECT_IRQ_STATUS = SELECT_ENC_FRAMING_TAG + 1;
  localparam int unsigned SELECT_IRQ_ENABLE = SELECT_IRQ_STATUS + 1;
  localparam int unsigned SELECT_STAT = SELECT_IRQ_ENABLE + 1;
  localparam int unsigned SELECT_ENABLE_HIGH = SELECT_STAT + NUM_STATS;
  localparam int unsigned SELECT_RECORD = SELECT_ENABLE_HIGH + 1;
  localparam int unsigned SELECT_SHADOW = SELECT_RECORD + 1;
  localparam int unsigned NUM_SELECTS = SELECT_SHADOW + STATUS_WORDS - 1;

  logic [31:0] dec_staging_q[5];
  logic [ROW_MAP_WORDS-1:0][31:0] row_map_q;
  logic row_map_word;
  logic [31:0] enc_staging_q[2];
  logic [ERROR_W-1:0] error_q;
  vx_pkg::tag_t framing_tag_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [31:0] stat_q[NUM_STATS];
  logic [31:0] enable_high_q;
  vx_pkg::status_t record_q;
  vx_pkg::status_t shadow_q;

  logic [WORD_W-1:0] word;
  logic access;
  logic write_access;
  logic mapped;
  logic last_status_word;
  logic dec_push_write;
  logic enc_push_write;
  logic dec_invalid;
  logic enc_invalid;
  vx_pkg::code_e dec_staged_col_code;
  vx_pkg::short_t dec_staged_col_short;
  vx_pkg::code_e enc_staged_col_code;
  vx_pkg::short_t enc_staged_col_short;
  logic [vx_pkg::POS_W-1:0] dec_stride;
  logic [vx_pkg::POS_W-1:0] dec_offset;
  logic [vx_pkg::POS_W-1:0] enc_stride;
  logic [vx_pkg::POS_W-1:0] enc_offset;
  logic [1:0] dec_staged_depth;
  logic [1:0] enc_staged_depth;
  logic [vx_pkg::PLANE_STEP_W-1:0] dec_stride_planes;
  logic [vx_pkg::PLANE_STEP_W-1:0] dec_offset_planes;
  logic [vx_pkg::PLANE_STEP_W-1:0] enc_stride_planes;
  logic [vx_pkg::PLANE_STEP_W-1:0] enc_offset_planes;
  logic [ERROR_W-1:0] error_set;
  logic [ERROR_W-1:0] error_clear;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [NUM_STATS-1:0] stat_event;
  logic [31:0] stat_amount[NUM_STATS];
  logic enc_block_sent_q;
  logic return_done_q;
  logic dec_accept;
  logic enc_accept;
  logic dec_push_q;
  logic enc_push_q;
  logic [vx_pkg::HALF_ITER_W-1:0] sent_half_iters_q;
  logic [vx_pkg::BLOCK_COUNT_W-1:0] sent_corrected_q;
  logic sent_hinted_q;
  logic sent_failed_q;
  logic decode;
  logic [NUM_SELECTS-1:0] word_select;
  logic level_select;
  logic enable_low_select;
  logic [NUM_SELECTS-1:0] read_select_q;
  logic level_select_q;
  logic enable_low_select_q;
  logic unmapped_q;
  logic [31:0] word_value[NUM_SELECTS];
  (* keep *) logic [31:0] local_data;

  function automatic logic [31:0] saturating_add(logic [31:0] value, logic [31:0] increment);
    logic [32:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return sum[32] ? COUNTER_MAX : sum[31:0];
  endfunction

  // the counters lie from STAT_DEC_BLOCKS up, apart from STAT_RETURNED and STAT_HINTED
  function automatic logic [WORD_W-1:0] stat_address(int unsigned index);
    if (index == 32'(STAT_RETURNED)) begin
      return ADDR_STAT_RETURNED;
    end
    if (index == 32'(STAT_HINTED)) begin
      return ADDR_STAT_HINTED;
    end
    return ADDR_STAT_DEC_BLOCKS + WORD_W'(index);
  endfunction

  function automatic logic [31:0] status_word(vx_pkg::status_t status, logic [4:0] index);
    logic [15:0][63:0] beats;
    beats = 1024'(vx_pkg::status_beats(status));
    return beats[index[4:1]][32*index[0]+:32];
  endfunction

  // apb access
  assign pready = ready;
  assign word = paddr[11:2];
  assign access = psel && penable && ready;
  assign write_access = access && pwrite;
  assign last_status_word = (word >= ADDR_LAST_STATUS0) &&
      (word < ADDR_LAST_STATUS0 + WORD_W'(STATUS_WORDS));
  assign row_map_word = (word >= ADDR_DEC_ROW_MAP0) &&
      (word < ADDR_DEC_ROW_MAP0 + WORD_W'(ROW_MAP_WORDS));

  always_comb begin
    case (word)
      ADDR_ID, ADDR_CONFIG, ADDR_DEC_DESC0, ADDR_DEC_DESC1, ADDR_DEC_DESC2, ADDR_DEC_DESC3,
      ADDR_DEC_DESC4, ADDR_DEC_PUSH, ADDR_ENC_DESC0, ADDR_ENC_DESC1, ADDR_ENC_PUSH,
      ADDR_QUEUE_LEVEL, ADDR_ERROR, ADDR_ENC_FRAMING_TAG, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE,
      ADDR_STAT_DEC_BLOCKS, ADDR_STAT_DEC_FAILED, ADDR_STAT_ENC_BLOCKS, ADDR_STAT_HALF_ITERS,
      ADDR_STAT_CORRECTED, ADDR_STAT_DEC_FRAMING, ADDR_STAT_ENABLE_LO, ADDR_STAT_ENABLE_HI,
      ADDR_STAT_RETURNED, ADDR_STAT_HINTED:
      mapped = 1'b1;
      default: mapped = last_status_word || row_map_word;
    endcase
  end

  // read word select
  always_comb begin
    word_select = '0;
    level_select = 1'b0;
    enable_low_select = 1'b0;
    case (word)
      ADDR_ID: word_select[SELECT_ID] = 1'b1;
      ADDR_CONFIG: word_select[SELECT_CONFIG] = 1'b1;
      ADDR_DEC_DESC0: word_select[SELECT_DEC_DESC] = 1'b1;
      ADDR_DEC_DESC1: word_select[SELECT_DEC_DESC+1] = 1'b1;
      ADDR_DEC_DESC2: word_select[SELECT_DEC_DESC+2] = 1'b1;
      ADDR_DEC_DESC3: word_select[SELECT_DEC_DESC+3] = 1'b1;
      ADDR_DEC_DESC4: word_select[SELECT_DEC_DESC+4] = 1'b1;
      ADDR_ENC_DESC0: word_select[SELECT_ENC_DESC] = 1'b1;
      ADDR_ENC_DESC1: word_select[SELECT_ENC_DESC+1] = 1'b1;
      ADDR_QUEUE_LEVEL: level_select = 1'b1;
      ADDR_ERROR: word_select[SELECT_ERROR] = 1'b1;
      ADDR_ENC_FRAMING_TAG: word_select[SELECT_ENC_FRAMING_TAG] = 1'b1;
      ADDR_IRQ_STATUS: word_select[SELECT_IRQ_STATUS] = 1'b1;
      ADDR_IRQ_ENABLE: word_select[SELECT_IRQ_ENABLE] = 1'b1;
      ADDR_STAT_ENABLE_LO: enable_low_select = 1'b1;
      ADDR_STAT_ENABLE_HI: word_select[SELECT_ENABLE_HIGH] = 1'b1;
      ADDR_LAST_STATUS0: word_select[SELECT_RECORD] = 1'b1;
      default: begin
        for (int unsigned i = 0; i < NUM_STATS; i++) begin
          word_select[SELECT_STAT+i] = word == stat_address(i);
        end
        for (int unsigned w = 1; w < STATUS_WORDS; w++) begin
          word_select[SELECT_SHADOW+w-1] = word == ADDR_LAST_STATUS0 + WORD_W'(w);
        end
        for (int unsigned w = 0; w < ROW_MAP_WORDS; w++) begin
          word_select[SELECT_ROW_MAP+w] = word == ADDR_DEC_ROW_MAP0 + WORD_W'(w);
        end
      end
    endcase
  end

  // The address is decoded in the setup phase and in wait states, and the
  // access phase reads through the registered select. The selects have no
  // reset, so that a transfer set up while the block is still in reset reads
  // its word once the block is ready.
  assign decode = psel && !(penable && ready);

  always_ff @(posedge clk) begin
    read_select_q <= (decode && !pwrite) ? word_select : '0;
    level_select_q <= decode && !pwrite && level_select;
    enable_low_select_q <= decode && !pwrite && enable_low_select;
    unmapped_q <= decode && !mapped;
  end

  assign pslverr = psel && penable && unmapped_q;

  // descriptor pushes
  assign dec_staged_col_code = vx_pkg::code_e'(dec_staging_q[0][3:2]);
  assign dec_staged_col_short = dec_staging_q[0][29:25];
  assign enc_staged_col_code = vx_pkg::code_e'(enc_staging_q[0][3:2]);
  assign enc_staged_col_short = enc_staging_q[0][29:25];

  // A depth code field of 0 selects no third dimension, and codes 1 to 3
  // are the row and column codes plus one.
  assign dec_staged_depth = dec_staging_q[2][31:30];
  assign enc_staged_depth = enc_staging_q[0][31:30];

  assign dec_push_desc = '{
          depth_en: dec_staged_depth != '0,
          depth_code: vx_pkg::code_e'(dec_staged_depth - 2'd1),
          depth_short: dec_staging_q[2][14:10],
          offset_planes: dec_offset_planes,
          stride_planes: dec_stride_planes,
          row_map: row_map_q,
          row_only: dec_staging_q[0][31],
          tracks_minus_one: dec_staging_q[2][28:24],
          hint_en: dec_staging_q[0][30],
          return_en: dec_staging_q[0][19],
          col_short: dec_staged_col_short,
          row_short: dec_staging_q[0][24:20],
          beta_table: dec_staging_q[4],
          alpha_table: dec_staging_q[3],
          skip_threshold: dec_staging_q[2][20:16],
          reduce_threshold: dec_staging_q[2][9:0],
          tag: dec_staging_q[1][31:16],
          offset: dec_offset,
          stride: dec_stride,
          reduce_en: dec_staging_q[0][18],
          skip_en: dec_staging_q[0][17],
          early_term_en: dec_staging_q[0][16],
          reduced_p: dec_staging_q[0][14:12],
          p: dec_staging_q[0][10:8],
          max_half_iters: dec_staging_q[0][7:4],
          col_code: dec_staged_col_code,
          row_code: vx_pkg::code_e'(dec_staging_q[0][1:0])
      };
  assign enc_push_desc = '{
          depth_en: enc_staged_depth != '0,
          depth_code: vx_pkg::code_e'(enc_staged_depth - 2'd1),
          depth_short: enc_staging_q[0][14:10],
          offset_planes: enc_offset_planes,
          stride_planes: enc_stride_planes,
          col_short: enc_staged_col_short,
          row_short: enc_staging_q[0][24:20],
          tag: enc_staging_q[1][31:16],
          offset: enc_offset,
          stride: enc_stride,
          col_code: enc_staged_col_code,
          row_code: vx_pkg::code_e'(enc_staging_q[0][1:0])
      };

  // refusals and the interleave modulo n_c'
  vx_apb_desc_checks u_desc_checks (
      .clk(clk),
      .rst_n(rst_n),
      .dec_push_desc(dec_push_desc),
      .enc_push_desc(enc_push_desc),
      .dec_staged_stride(dec_staging_q[1][7:0]),
      .dec_staged_offset(dec_staging_q[1][15:8]),
      .enc_staged_stride(enc_staging_q[1][7:0]),
      .enc_staged_offset(enc_staging_q[1][15:8]),
      .dec_invalid(dec_invalid),
      .enc_invalid(enc_invalid),
      .dec_stride(dec_stride),
      .dec_offset(dec_offset),
      .enc_stride(enc_stride),
      .enc_offset(enc_offset),
      .dec_stride_planes(dec_stride_planes),
      .dec_offset_planes(dec_offset_planes),
      .enc_stride_planes(enc_stride_planes),
      .enc_offset_planes(enc_offset_planes)
  );

  assign dec_push_write = write_access && (word == ADDR_DEC_PUSH);
  assign enc_push_write = write_access && (word == ADDR_ENC_PUSH);
  assign dec_accept = dec_push_write && !dec_invalid && !dec_full;
  assign enc_accept = enc_push_write && !enc_invalid && !enc_full;

  // A push is decided in the access cycle and reaches its queue one edge
  // later. Only the interleave needs a register on the descriptor ports,
  // because the staging registers cannot be written again before the queue
  // takes the push.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_push_q <= 1'b0;
      enc_push_q <= 1'b0;
    end else begin
      dec_push_q <= dec_accept;
      enc_push_q <= enc_accept;
    end
  end

  assign dec_push = dec_push_q;
  assign enc_push = enc_push_q;

  // Register the sent encoder block and the returned frame, because both
  // arrive through logic from an output handshake. They count one cycle late,
  // and the encoder block sets ENC_DONE then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_block_sent_q <= 1'b0;
      return_done_q <= 1'b0;
    end else begin
      enc_block_sent_q <= enc_block_sent;
      return_done_q <= return_done;
    end
  end

  // error and interrupt events, where a set wins over a clear
  always_comb begin
    error_set = '0;
    error_set[ERROR_DEC_FULL] = dec_push_write && dec_full;
    error_set[ERROR_DEC_INVALID] = dec_push_write && dec_invalid;
    error_set[ERROR_ENC_FULL] = enc_push_write && enc_full;
    error_set[ERROR_ENC_INVALID] = enc_push_write && enc_invalid;
    error_set[ERROR_ENC_FRAMING] = enc_framing_error;
    irq_set = '0;
    irq_set[IRQ_DEC_DONE] = status_sent;
    irq_set[IRQ_DEC_FAIL] = status_sent && sent_failed_q;
    irq_set[IRQ_ENC_DONE] = enc_block_sent_q;
    irq_set[IRQ_ERROR] = |error_set;
  end

  assign error_clear = (write_access && (word == ADDR_ERROR)) ? pwdata[ERROR_W-1:0] : '0;
  assign irq_clear   = (write_access && (word == ADDR_IRQ_STATUS)) ? pwdata[IRQ_W-1:0] : '0;

  // statistics
  // The event only enables the counter, and the adders take a copy of the
  // summed fields from the cycle before. The output unit holds sent_status
  // for at least that cycle, and the late input stays out of the adders.
  // The hinted count is reduced in that copy too, and the failure of a block
  // is decided there. A row-only block never succeeds, so it counts as failed
  // when its rows-valid flag is clear.
  always_ff @(posedge clk) begin
    sent_half_iters_q <= sent_status.half_iters;
    sent_corrected_q  <= sent_status.corrected_bits;
    sent_hinted_q     <= sent_status.hinted_count != '0;
    sent_failed_q     <= sent_status.row_only ? !sent_status.rows_valid : !sent_status.success;
  end

  always_comb begin
    stat_event[STAT_DEC_BLOCKS] = status_sent;
    stat_event[STAT_DEC_FAILED] = status_sent && sent_failed_q;
    stat_event[STAT_ENC_BLOCKS] = enc_block_sent_q;
    stat_event[STAT_HALF_ITERS] = status_sent;
    stat_event[STAT_CORRECTED] = status_sent;
    stat_event[STAT_DEC_FRAMING] = status_sent && sent_status.framing_error;
    stat_event[STAT_RETURNED] = return_done_q;
    stat_event[STAT_HINTED] = status_sent && sent_hinted_q;
    stat_amount[STAT_DEC_BLOCKS] = 32'd1;
    stat_amount[STAT_DEC_FAILED] = 32'd1;
    stat_amount[STAT_ENC_BLOCKS] = 32'd1;
    stat_amount[STAT_HALF_ITERS] = 32'(sent_half_iters_q);
    stat_amount[STAT_CORRECTED] = 32'(sent_corrected_q);
    stat_amount[STAT_DEC_FRAMING] = 32'd1;
    stat_amount[STAT_RETURNED] = 32'd1;
    stat_amount[STAT_HINTED] = 32'd1;
  end

  // registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < 5; i++) dec_staging_q[i] <= '0;
      row_map_q <= '0;
      for (int unsigned i = 0; i < 2; i++) enc_staging_q[i] <= '0;
      for (int unsigned i = 0; i < NUM_STATS; i++) stat_q[i] <= '0;
      error_q <= '0;
      framing_tag_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      enable_high_q <= '0;
      record_q <= '0;
      shadow_q <= '0;
    end else begin
      if (write_access) begin
        case (word)
          ADDR_DEC_DESC0: dec_staging_q[0] <= pwdata;
          ADDR_DEC_DESC1: dec_staging_q[1] <= pwdata;
          ADDR_DEC_DESC2: dec_staging_q[2] <= pwdata;
          ADDR_DEC_DESC3: dec_staging_q[3] <= pwdata;
          ADDR_DEC_DESC4: dec_staging_q[4] <= pwdata;
          ADDR_ENC_DESC0: enc_staging_q[0] <= pwdata;
          ADDR_ENC_DESC1: enc_staging_q[1] <= pwdata;
          ADDR_IRQ_ENABLE: irq_enable_q <= pwdata[IRQ_W-1:0];
          default: ;
        endcase
        for (int unsigned w = 0; w < ROW_MAP_WORDS; w++) begin
          if (word == ADDR_DEC_ROW_MAP0 + WORD_W'(w)) begin
            row_map_q[w] <= pwdata;
          end
        end
      end

      error_q <= (error_q & ~error_clear) | error_set;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (enc_framing_error) begin
        framing_tag_q <= enc_framing_tag;
      end

      for (int unsigned i = 0; i < NUM_STATS; i++) begin
        if (stat_event[i]) begin
          stat_q[i] <= saturating_add(stat_q[i], stat_amount[i]);
        end
      end

      // two-word reads
      if (access && enable_low_select_q) begin
        enable_high_q <= enable_count[63:32];
      end
      if (access && read_select_q[SELECT_RECORD]) begin
        shadow_q <= record_q;
      end
      if (status_sent) begin
        record_q <= sent_status;
      end
    end
  end

  // read data
  always_comb begin
    word_value[SELECT_ID] = ID_VALUE;
    word_value[SELECT_CONFIG] = {20'd0, 4'(CFG.queue_depth), 8'(CFG.num_engines)};
    for (int unsigned i = 0; i < 5; i++) word_value[SELECT_DEC_DESC+i] = dec_staging_q[i];
    for (int unsigned w = 0; w < ROW_MAP_WORDS; w++) word_value[SELECT_ROW_MAP+w] = row_map_q[w];
    for (int unsigned i = 0; i < 2; i++) word_value[SELECT_ENC_DESC+i] = enc_staging_q[i];
    word_value[SELECT_ERROR] = 32'(error_q);
    word_value[SELECT_ENC_FRAMING_TAG] = 32'(framing_tag_q);
    word_value[SELECT_IRQ_STATUS] = 32'(irq_status_q);
    word_value[SELECT_IRQ_ENABLE] = 32'(irq_enable_q);
    for (int unsigned i = 0; i < NUM_STATS; i++) word_value[SELECT_STAT+i] = stat_q[i];
    word_value[SELECT_ENABLE_HIGH] = enable_high_q;
    word_value[SELECT_RECORD] = status_word(record_q, 5'd0);
    for (int unsigned w = 1; w < STATUS_WORDS; w++) begin
      word_value[SELECT_SHADOW+w-1] = status_word(shadow_q, 5'(w));
    end
  end

  always_comb begin
    local_data = '0;
    for (int unsigned i = 0; i < NUM_SELECTS; i++) begin
      local_data = local_data | ({32{read_select_q[i]}} & word_value[i]);
    end
  end

  // The queue levels and the enable counter come late from other units. The
  // kept local_data stops synthesis from merging them into the select tree,
  // so they pass through the last gate alone.
  assign prdata = local_data | ({32{level_select_q}} & {21'd0, enc_level, 5'd0, dec_level}) |
      ({32{enable_low_select_q}} & enable_count[31:0]);
  assign irq = |(irq_status_q & irq_enable_q);

`ifndef SYNTHESIS
  int unsigned dec_column_length;
  int unsigned enc_column_length;

  assign dec_column_length = vx_pkg::line_n(dec_push_desc.col_code, dec_push_desc.col_short);
  assign enc_column_length = vx_pkg::line_n(enc_push_desc.col_code, enc_push_desc.col_short);

  enable_within_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("vx_apb_regs: penable without psel");

  access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("vx_apb_regs: setup phase not followed by an access phase");

  setup_held :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      {paddr, pwrite, pwdata}
  ))
  else $error("vx_apb_regs: transfer changed between setup and access");

  access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata}
  ))
  else $error("vx_apb_regs: transfer changed while waiting");

  no_ready_before_block :
  assert property (@(posedge clk) !ready |-> !pready)
  else $error("vx_apb_regs: pready while the block is not ready");

  error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("vx_apb_regs: pslverr outside an access phase");

  access_follows_decode :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(decode))
  else $error("vx_apb_regs: access phase without a setup phase");

  access_phases_apart :
  assert property (@(posedge clk) disable iff (!rst_n) access |=> !penable)
  else $error("vx_apb_regs: access phases in consecutive cycles");

  one_push_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_push || enc_push |-> !dec_push_write && !enc_push_write)
  else $error("vx_apb_regs: push decided before the previous push reached its queue");

  // the map check of vx_apb_desc_checks is registered from the staging a cycle ahead
  dec_map_staged_before_push :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push_write |-> $stable(
      {dec_push_desc.row_map, dec_push_desc.col_code, dec_push_desc.col_short}
  ))
  else $error("vx_apb_regs: row map or column shape changed in the cycle before a push");

  // so is the size check of a 3D block
  dec_shape_staged_before_push :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push_write |-> $stable(
      {dec_push_desc.row_code, dec_push_desc.row_short, dec_staged_depth, dec_push_desc.depth_short}
  ))
  else $error("vx_apb_regs: decoder shape changed in the cycle before a push");

  enc_shape_staged_before_push :
  assert property (@(posedge clk) disable iff (!rst_n) enc_push_write |-> $stable(
      {
        enc_push_desc.row_code,
        enc_push_desc.row_short,
        enc_push_desc.col_code,
        enc_push_desc.col_short,
        enc_staged_depth,
        enc_push_desc.depth_short
      }
  ))
  else $error("vx_apb_regs: encoder shape changed in the cycle before a push");

  dec_staging_held :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push |-> $stable(dec_push_desc))
  else $error("vx_apb_regs: decoder staging changed under a push");

  enc_staging_held :
  assert property (@(posedge clk) disable iff (!rst_n) enc_push |-> $stable(enc_push_desc))
  else $error("vx_apb_regs: encoder staging changed under a push");

  status_held_before_sent :
  assert property (@(posedge clk) disable iff (!rst_n) status_sent |-> $stable(sent_status))
  else $error("vx_apb_regs: sent_status changed in the cycle before status_sent");

  push_only_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_push && dec_full) && !(enc_push && enc_full))
  else $error("vx_apb_regs: push into a full queue");

  dec_pushed_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push |-> !$past(dec_invalid))
  else $error("vx_apb_regs: refused decoder descriptor pushed");

  enc_pushed_valid :
  assert property (@(posedge clk) disable iff (!rst_n) enc_push |-> !$past(enc_invalid))
  else $error("vx_apb_regs: refused encoder descriptor pushed");

  dec_interleave_reduced :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_push |-> 32'(dec_push_desc.stride) < dec_column_length &&
        32'(dec_push_desc.offset) < dec_column_length)
  else $error("vx_apb_regs: decoder interleave not reduced modulo n_c'");

  enc_interleave_reduced :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_push |-> 32'(enc_push_desc.stride) < enc_column_length &&
        32'(enc_push_desc.offset) < enc_column_length)
  else $error("vx_apb_regs: encoder interleave not reduced modulo n_c'");

  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q))
  else $error("vx_apb_regs: irq out of step with status and enable");
`endif

endmodule
