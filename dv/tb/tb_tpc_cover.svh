  // cover points of the test plan
  localparam int unsigned NUM_COVERS = 102;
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
  localparam int unsigned COVER_ROW_ONLY = 77;
  localparam int unsigned COVER_ROWS_VALID = 78;
  localparam int unsigned COVER_ROW_NO_DATA = 79;
  localparam int unsigned COVER_ROW_DEAD = 80;
  localparam int unsigned COVER_ROW_LIMIT = 81;
  localparam int unsigned COVER_ROW_ZERO_EXIT = 82;
  localparam int unsigned COVER_ROW_SKIPPED = 83;
  localparam int unsigned COVER_ROW_HINTED = 84;
  localparam int unsigned COVER_ROW_FRAMING = 85;
  localparam int unsigned COVER_ROW_REFUSED = 86;
  localparam int unsigned COVER_ROW_RESET_MID = 87;
  localparam int unsigned COVER_THIRD = 88;
  localparam int unsigned COVER_THIRD_SUCCESS = 89;
  localparam int unsigned COVER_THIRD_FAILED = 90;
  localparam int unsigned COVER_THIRD_EARLY_EXIT = 91;
  localparam int unsigned COVER_THIRD_ZERO_EXIT = 92;
  localparam int unsigned COVER_THIRD_OVERLOAD = 93;
  localparam int unsigned COVER_THIRD_DEPTH_LONG = 94;
  localparam int unsigned COVER_THIRD_DEPTH_ODD = 95;
  localparam int unsigned COVER_THIRD_RET_FRAME = 96;
  localparam int unsigned COVER_THIRD_DEPTH_BEAT = 97;
  localparam int unsigned COVER_THIRD_HINTED = 98;
  localparam int unsigned COVER_THIRD_RESET_MID = 99;
  localparam int unsigned COVER_THIRD_REFUSED = 100;
  localparam int unsigned COVER_THIRD_SWITCH = 101;
  localparam int unsigned BACK_TO_BACK_CYCLES = 16;
  localparam int unsigned HINT_BACK_TO_BACK_CYCLES = 32;
  localparam int unsigned FRAMING_FLAGS = 4;

  logic [NUM_COVERS-1:0] cover_hit;
  int unsigned cover_count[NUM_COVERS];
  string cover_name[NUM_COVERS];
  logic first_cycle_after_reset;
  logic first_dec_beat_after_reset;
  logic half_group_beat;
  int unsigned llr_block_index;
  logic ret_done_event;
  logic [3:0] frame_limit;
  logic row_block_done;
  logic third_block_done;

  assign ret_done_event = tb_rst_n && m_ret_tvalid && m_ret_tready && m_ret_tlast &&
      ret_frame_block < num_dec_blocks;
  assign frame_limit = ret_frame_block < num_dec_blocks ? dec_desc[ret_frame_block].desc0.max_half_iters : '0;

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
        !engine_expect[engine_pointer].column;
    cover_hit[COVER_HALF_COL_GROUP] = half_group_beat &&
        engine_expect[engine_pointer].column;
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

    // row-only blocks
    row_block_done = block_done_pulse && block_done_flags[FLAG_ROW_ONLY];
    cover_hit[COVER_ROW_ONLY] = row_block_done;
    cover_hit[COVER_ROWS_VALID] = row_block_done && block_done_flags[FLAG_ROWS_VALID];
    cover_hit[COVER_ROW_NO_DATA] = row_block_done && block_done_flags[FLAG_NO_DATA];
    cover_hit[COVER_ROW_DEAD] = row_block_done && block_done_flags[FLAG_DEAD_ROW];
    cover_hit[COVER_ROW_LIMIT] = row_block_done && block_done_flags[FLAG_NOT_CONVERGED];
    cover_hit[COVER_ROW_ZERO_EXIT] = row_block_done && block_done_flags[FLAG_ZERO_EXIT];
    cover_hit[COVER_ROW_SKIPPED] = row_block_done && block_done_flags[FLAG_SKIPPED];
    cover_hit[COVER_ROW_HINTED] = row_block_done && block_done_hints[HINT_MATCHED] &&
        block_done_hints[HINT_HINTED];
    cover_hit[COVER_ROW_FRAMING] = row_block_done &&
        block_done_flags[FLAG_EARLY_TLAST+:FRAMING_FLAGS] != '0;
    cover_hit[COVER_ROW_REFUSED] = counter_moved[6];
    cover_hit[COVER_ROW_RESET_MID] = reset_taken && !reset_sampled && reset_row_mid;

    // 3D blocks
    third_block_done = block_done_pulse && block_done_flags[FLAG_THIRD];
    cover_hit[COVER_THIRD] = third_block_done;
    cover_hit[COVER_THIRD_SUCCESS] = third_block_done && block_done_flags[FLAG_SUCCESS];
    cover_hit[COVER_THIRD_FAILED] = third_block_done && !block_done_flags[FLAG_SUCCESS];
    cover_hit[COVER_THIRD_EARLY_EXIT] = third_block_done && block_done_flags[FLAG_EARLY_EXIT];
    cover_hit[COVER_THIRD_ZERO_EXIT] = third_block_done && block_done_flags[FLAG_ZERO_EXIT];
    cover_hit[COVER_THIRD_OVERLOAD] = third_block_done && block_done_flags[FLAG_OVERLOAD];
    cover_hit[COVER_THIRD_DEPTH_LONG] = third_block_done && block_done_flags[FLAG_DEPTH_LONG];
    cover_hit[COVER_THIRD_DEPTH_ODD] = third_block_done && block_done_flags[FLAG_DEPTH_ODD];
    cover_hit[COVER_THIRD_RET_FRAME] = ret_done_event && third_block(ret_frame_block);
    cover_hit[COVER_THIRD_DEPTH_BEAT] = tb_rst_n && u_dut.engine_out_valid == '1 &&
        engine_pointer < num_engine && engine_expect[engine_pointer].depth;
    cover_hit[COVER_THIRD_HINTED] = third_block_done && block_done_hints[HINT_MATCHED] &&
        block_done_hints[HINT_HINTED];
    cover_hit[COVER_THIRD_RESET_MID] = reset_taken && !reset_sampled && reset_third_mid;
    cover_hit[COVER_THIRD_REFUSED] = counter_moved[7];
    cover_hit[COVER_THIRD_SWITCH] = cover_hit[COVER_SIZE_CHANGE] &&
        llr_block_index > section_start() &&
        third_block(llr_block_index) != third_block(llr_block_index - 1);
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
    cover_name[COVER_ROW_ONLY] = "row-only block decoded";
    cover_name[COVER_ROWS_VALID] = "row-only block with rows valid";
    cover_name[COVER_ROW_NO_DATA] = "row-only block without data beats";
    cover_name[COVER_ROW_DEAD] = "row-only block with a dead listed row";
    cover_name[COVER_ROW_LIMIT] = "row-only block at its limit without rows valid";
    cover_name[COVER_ROW_ZERO_EXIT] = "row-only block, zero-iteration exit";
    cover_name[COVER_ROW_SKIPPED] = "row-only block, skipped line";
    cover_name[COVER_ROW_HINTED] = "row-only block with a hint list applied";
    cover_name[COVER_ROW_FRAMING] = "row-only block, framing error";
    cover_name[COVER_ROW_REFUSED] = "push refused by a row-only rule";
    cover_name[COVER_ROW_RESET_MID] = "reset inside a row-only block";
    cover_name[COVER_THIRD] = "3D block decoded";
    cover_name[COVER_THIRD_SUCCESS] = "3D block with success";
    cover_name[COVER_THIRD_FAILED] = "3D block without success";
    cover_name[COVER_THIRD_EARLY_EXIT] = "3D block, early exit";
    cover_name[COVER_THIRD_ZERO_EXIT] = "3D block, zero-iteration exit";
    cover_name[COVER_THIRD_OVERLOAD] = "3D block, erasure overload";
    cover_name[COVER_THIRD_DEPTH_LONG] = "3D block with the (128,120) depth code";
    cover_name[COVER_THIRD_DEPTH_ODD] = "3D block with an odd word count of a depth line";
    cover_name[COVER_THIRD_RET_FRAME] = "return frame of a 3D block";
    cover_name[COVER_THIRD_DEPTH_BEAT] = "engine output beat, depth half-iteration";
    cover_name[COVER_THIRD_HINTED] = "3D block with a hint list applied";
    cover_name[COVER_THIRD_RESET_MID] = "reset inside a 3D block";
    cover_name[COVER_THIRD_REFUSED] = "push with a depth code refused";
    cover_name[COVER_THIRD_SWITCH] = "2D and 3D blocks back to back";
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
    counter_moved[6]   <= row_rule_refusals != refusals_seen[5];
    counter_moved[7]   <= depth_refusals != refusals_seen[6];
    refusals_seen[6]   <= depth_refusals;
    refusals_seen[3]   <= shortening_refusals;
    refusals_seen[4]   <= stride_refusals;
    refusals_seen[5]   <= row_rule_refusals;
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
