  // An encoder descriptor with a delay waits until the block's first beat has
  // stalled for that many cycles. An early delay waits only until the source
  // is within its beat count of that first beat, so that the push lands near
  // the end of the block before, and an llr gate until the llr source has
  // reached its beat. The tail of a block cut by a reset is dropped only once
  // a descriptor is queued, so the other delays end there.
  function automatic logic encoder_push_due(int unsigned block);
    enc_push_record_t delay;
    delay = enc_push_delay[block];
    if (delay == NONE) return 1'b1;
    if (delay.llr_gate && !delay.early) begin
      return llr_pointer >= delay.beat || llr_held_by_hints();
    end
    if (enc_drop_tail) return 1'b1;
    if (delay.early) begin
      return enc_in_pointer + 32'(delay.beat) >= enc_in_start(block);
    end
    return enc_in_pointer == enc_in_start(
        block
    ) && s_enc_tvalid && !s_enc_tready && enc_stall_cycles >= 32'(delay.beat);
  endfunction

  // encoder blocks whose start lies past an unchecked framing case wait
  function automatic logic encoder_push_allowed(int unsigned block);
    int unsigned events;
    events = 0;
    for (int unsigned i = 0; i < enc_in_start(block) && i < num_enc_in; i++) begin
      if (enc_in[i].event_beat) events++;
    end
    return framing_checked >= events;
  endfunction

  // apb sequence
  task automatic final_checks();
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
    queue_level_t level;
    int unsigned dec_limit;
    int unsigned enc_limit_blocks;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    after_release();
    apb_check(ADDR_CONFIG, CONFIG_VALUE, "CONFIG");
    if (row_only_test()) row_maps_cleared();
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
        if (row_only_test()) row_maps_cleared();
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
                   out_pointer < num_out && dec_out[out_pointer].last) begin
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
        if (!apb_aborted && dec_pushed < dec_limit && 32'(level.dec) < QUEUE_DEPTH) begin
          push_decoder(dec_pushed);
          if (!apb_aborted) dec_pushed++;
        end
        if (!apb_aborted && enc_pushed < enc_limit_blocks && 32'(level.enc) < QUEUE_DEPTH &&
            encoder_push_allowed(
                enc_pushed
            ) && encoder_push_due(
                enc_pushed
            )) begin
          if (enc_push_delay[enc_pushed] != NONE && enc_push_delay[enc_pushed].early) begin
            $display("encoder block %0d pushed %0d beats before its first beat", enc_pushed,
                     enc_in_start(enc_pushed) - enc_in_pointer);
            delayed_pushes++;
          end else if (enc_push_delay[enc_pushed] != NONE && enc_push_delay[enc_pushed].llr_gate) begin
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
