  // llr source, fed from the vectors or from the read channel model
  llr_record_t llr_beat;
  assign llr_beat = llr_in[llr_pointer];

  always @(posedge clk) begin
    if (!tb_rst_n && !reset_taken) begin
      s_llr_tvalid <= started && llr_enabled && llr_pointer < llr_available &&
          llr_beat.kind != KIND_RESET;
    end else if (!tb_rst_n) begin
      if (!llr_reset_seen) begin
        llr_reset_seen <= 1'b1;

        // the tail of a cut block stays on offer through the reset
        if (reset_tail && llr_pointer < reset_marker && !llr_beat.kind[KIND_USER]) begin
          llr_drop_tail <= 1'b1;
          s_llr_tvalid  <= 1'b1;
        end else begin
          llr_drop_tail <= 1'b0;
          llr_pointer <= reset_marker + 1;
          s_llr_tvalid  <= reset_marker + 1 < llr_available &&
              llr_in[reset_marker+1].kind != KIND_RESET;
        end
      end
    end else begin
      if (!(s_llr_tvalid && !s_llr_tready)) begin
        int unsigned next;
        next = (s_llr_tvalid && s_llr_tready) ? llr_pointer + 1 : llr_pointer;
        if (llr_drop_tail &&
            (llr_in[next].kind == KIND_RESET || llr_in[next].kind[KIND_USER])) begin
          next = reset_marker + 1;
          llr_drop_tail <= 1'b0;
        end
        llr_pointer <= next;
        if (llr_enabled && next < llr_available && llr_in[next].kind != KIND_RESET &&
            !(source_hold && llr_in[next].kind[KIND_USER])) begin
          s_llr_tvalid <= reset_trigger || $urandom_range(99) < llr_valid_percent;
        end else begin
          s_llr_tvalid <= 1'b0;
        end
      end
    end
  end

  assign s_llr_tdata = llr_beat.data;
  assign s_llr_tuser = llr_beat.kind[KIND_USER];
  assign s_llr_tlast = llr_beat.kind[KIND_LAST];

  // servo hint source, which stops before the limit of the next reset
  assign hint_limit = reset_index < num_resets ?
      int'(reset_table[reset_index].hint_limit) : num_hint;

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
      hold = race_armed && !race_release && next < num_out && dec_out[next].last;
      m_dec_tready <= !sink_hold && !hold && !dec_held(next_block) && (dec_steady(next_block) ||
          $urandom_range(99) < dec_ready_percent);
      if (m_dec_tvalid && m_dec_tready) begin
        out_checks <= out_checks + 1;
        if (out_pointer >= num_out) begin
          $display("error: decoded beat %h user %b last %b after the last expected beat",
                   m_dec_tdata, m_dec_tuser, m_dec_tlast);
          out_errors <= out_errors + 1;
        end else if (m_dec_tdata !== dec_out[out_pointer].data ||
                     {m_dec_tlast, m_dec_tuser} !== {dec_out[out_pointer].last,
                                                     dec_out[out_pointer].user}) begin
          $display(
              "error: tag %h decoded beat %0d: data %h user %b last %b, expected %h user %b last %b",
              dec_desc[out_block].desc1.tag, out_pointer - out_start(out_block), m_dec_tdata,
              m_dec_tuser, m_dec_tlast, dec_out[out_pointer].data, dec_out[out_pointer].user,
              dec_out[out_pointer].last);
          out_errors <= out_errors + 1;
        end
        if (m_dec_tuser[0] && out_block < MAX_BLOCKS) first_beat_cycle[out_block] <= cycle;

        // block enable count from status beat 2
        if (out_block < num_dec_blocks && out_pointer == status_start(out_block) + 2) begin
          if (out_block < power_blocks)
            power_enable_rtl <= power_enable_rtl + 64'(enable_cycles(m_dec_tdata));
          else baseline_enable_rtl <= baseline_enable_rtl + 64'(enable_cycles(m_dec_tdata));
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
          if (m_ret_tdata !== ret_out[ret_pointer].data ||
              {m_ret_tlast, m_ret_tuser} !== {ret_out[ret_pointer].last, ret_out[ret_pointer].user}) begin
            $display("error: tag %h return beat %0d of %0d: data %h user %b last %b, expected %h user %b last %b",
                     dec_desc[ret_frame_block].desc1.tag, beat, ret_count(ret_frame_block),
                     m_ret_tdata, m_ret_tuser, m_ret_tlast, ret_out[ret_pointer].data,
                     ret_out[ret_pointer].user, ret_out[ret_pointer].last);
            ret_errors <= ret_errors + 1;
          end
          if (ret_frame_block >= section_start() + llr_blocks_started) begin
            $display("error: return beat of tag %h before the first llr beat of its block",
                     dec_desc[ret_frame_block].desc1.tag);
            ret_errors <= ret_errors + 1;
          end

          // the next round of the loop, formed from the frame as received
          if (ret_derived(ret_frame_block) != NONE) begin
            int unsigned target;
            logic [RET_W-1:0] formed;
            target = int'(ret_derived(ret_frame_block)) + beat;
            formed = next_round_beat(llr_in[ret_channel(ret_frame_block)+beat].data,
                                     m_ret_tdata, beat, frame_line_length(ret_frame_block));
            loop_beats <= loop_beats + 1;
            if (formed !== llr_in[target].data) begin
              $display("error: tag %h next round beat %0d formed %h, the model has %h",
                       dec_desc[ret_frame_block].desc1.tag, beat, formed, llr_in[target].data);
              loop_errors <= loop_errors + 1;
            end
            llr_in[target].data = formed;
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
                 ret_hold_cycles, cycle, dec_desc[ret_frame_block].desc1.tag);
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
                   dec_desc[block].desc1.tag, dec_hold_offered);
        end else begin
          $display("%s: decoded output of tag %h held for %0d cycles, its frame of %0d beats sent after %0d of them",
                   test_name, dec_desc[block].desc1.tag, dec_hold_offered, ret_count(block),
                   dec_hold_frame_at == NONE ? dec_hold_offered : dec_hold_frame_at);
        end
      end else if (dec_hold_offered >= dec_hold_limit(block)) begin
        dec_released[block] <= 1'b1;
        dec_holds_done <= dec_holds_done + 1;
        $display("error: tag %h has %0d return beats up to the end of its frame still to come after %0d cycles with the decoded output held",
                 dec_desc[block].desc1.tag, ret_start(block) + ret_count(block) - ret_pointer,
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

  // return ready and hint valid drawn again at the start of every period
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
      expected_valid = engine_pointer < num_engine ? engine_expect[engine_pointer].valid : '1;
      differs = 1'b0;
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        if (expected_valid[e] && u_dut.engine_out[e] !== engine_expect[engine_pointer].engine[e]) begin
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
        $display("error: tag %h engine beat %0d of %0d differs", dec_desc[block].desc1.tag,
                 engine_pointer - engine_start(block), engine_count(block));
        for (int unsigned e = 0; e < NUM_ENGINES && engine_errors < DETAIL_ERRORS; e++) begin
          if (expected_valid[e] && u_dut.engine_out[e] !== engine_expect[engine_pointer].engine[e]) begin
            $display("  engine %0d: decision %b ext %h, expected decision %b ext %h", e,
                     u_dut.engine_out[e].decision, u_dut.engine_out[e].ext,
                     engine_expect[engine_pointer].engine[e].decision,
                     engine_expect[engine_pointer].engine[e].ext);
          end
        end
        engine_errors <= engine_errors + 1;
      end
      engine_pointer <= engine_pointer + 1;
    end
  end

  // encoder source, which stops before the blocks meant for after the next reset
  enc_in_record_t enc_beat;
  int unsigned enc_limit;
  assign enc_beat = enc_in[enc_in_pointer];
  assign s_enc_tdata = enc_beat.data;
  assign s_enc_tuser = enc_beat.user;
  assign s_enc_tlast = enc_beat.last;
  assign enc_limit = enc_section_end < num_enc_blocks ? enc_in_start(enc_section_end) : num_enc_in;

  always @(posedge clk) begin
    if (!tb_rst_n && reset_taken) begin
      if (!enc_reset_seen) begin
        enc_reset_seen <= 1'b1;
        if (enc_in_pointer < enc_post_in && !enc_beat.user) begin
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
      if (enc_drop_tail && (next >= enc_post_in || enc_in[next].user)) begin
        next = enc_post_in;
        enc_drop_tail <= 1'b0;
      end
      enc_in_pointer <= next;
      s_enc_tvalid <= enc_enabled && next < enc_limit && !(source_hold && enc_in[next].user) &&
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
    return line_n(enc_desc[block].desc0.row_code, enc_desc[block].desc0.row_short);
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
        end else if (m_enc_tdata !== enc_out[enc_out_pointer].data ||
                     {m_enc_tlast, m_enc_tuser} !== {enc_out[enc_out_pointer].last,
                                                     enc_out[enc_out_pointer].user}) begin
          $display("error: encoder beat %0d: data %h user %b last %b, expected %h user %b last %b",
                   enc_out_pointer, m_enc_tdata, m_enc_tuser, m_enc_tlast,
                   enc_out[enc_out_pointer].data, enc_out[enc_out_pointer].user,
                   enc_out[enc_out_pointer].last);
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
            llr_record_t beat;
            if (base + 16 * quarter >= length) continue;
            beat = '0;
            for (int unsigned lane = 0; lane < 16; lane++) begin
              int unsigned position;
              position = 16 * quarter + lane;
              if (base + position < length) begin
                beat.data[IN_LANE_W*lane+:IN_LANE_W] = {
                  1'b0, channel_value(m_enc_tdata[position], noise[noise_pointer+position])
                };
              end else begin
                beat.data[IN_LANE_W*lane+:IN_LANE_W] = 8'($urandom);
              end
            end
            beat.kind[KIND_USER] = m_enc_tuser && quarter == 0;
            beat.kind[KIND_LAST] = m_enc_tlast && base + 16 * (quarter + 1) >= length;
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

  // first beats and encoder framing cases
  logic llr_first_taken;
  logic llr_marker_cuts;
  logic enc_first_taken;
  logic enc_framing_event;

  assign llr_first_taken = s_llr_tvalid && s_llr_tready && s_llr_tuser;
  assign llr_marker_cuts = llr_first_taken && llr_in_block;
  assign enc_first_taken = s_enc_tvalid && s_enc_tready && s_enc_tuser;
  assign enc_framing_event = tb_rst_n && s_enc_tvalid && s_enc_tready && enc_beat.event_beat;

  // framing cases, engine activity and llr blocks started
  always @(posedge clk) begin
    if (enc_framing_event) begin
      framing_seen   <= framing_seen + 1;
      framing_settle <= ENC_FRAMING_SETTLE;
      if (framing_seen < MAX_BLOCKS) framing_tag_seen[framing_seen] <= enc_beat.event_tag;
    end else if (framing_settle != 0) begin
      framing_settle <= framing_settle - 1;
    end
    if (tb_rst_n && u_dut.engine_out_valid != '0) last_engine_cycle <= cycle;
    if (!tb_rst_n) llr_blocks_started <= 0;
    else if (s_llr_tvalid && s_llr_tready && s_llr_tuser)
      llr_blocks_started <= llr_blocks_started + 1;
  end

  // A start marker that cuts a block is held, and its descriptor leaves at
  // the edge after which s_llr_tready rises again. The testbench sees that
  // edge only in the following cycle, so the level of that cycle is read one
  // lower than the copy.
  assign dec_late_take = llr_marker_held && s_llr_tready;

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

  // stream rates drawn again at the start of every period
  always @(posedge clk) begin
    if (percent_period != 0 && cycle % percent_period == 0) begin
      llr_valid_percent <= $urandom_range(stress[STRESS_HIGH+0], stress[STRESS_LOW+0]);
      dec_ready_percent <= $urandom_range(stress[STRESS_HIGH+1], stress[STRESS_LOW+1]);
      enc_valid_percent <= $urandom_range(stress[STRESS_HIGH+2], stress[STRESS_LOW+2]);
      enc_ready_percent <= $urandom_range(stress[STRESS_HIGH+3], stress[STRESS_LOW+3]);
    end
  end
