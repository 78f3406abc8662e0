  // register checks of top_apb, with both streams held back
  task automatic register_checks();
    dec_desc_words_t words;
    enc_desc_words_t encoder_words;
    logic [  4:0] invalid;
    logic [  4:0] full;
    apb_write(ADDR_DEC_DESC0 + 12'h8, 32'h0015_0123);
    apb_check(ADDR_DEC_DESC0 + 12'h8, 32'h0015_0123, "DEC_DESC2 read back");

    // every invalid decoder field, queue empty
    invalid = 5'(1 << ERROR_DEC_INVALID);
    for (int unsigned variant = 0; variant < 9; variant++) begin
      words = invalid_decoder_words(dec_desc[0], variant);
      expected_refusal <= invalid;
      refused_decoder_push(words, dec_row_map[0], invalid, '0, $sformatf(
                           "invalid decoder push %0d", variant));
    end

    // a full decoder queue, then a full queue and an invalid field at once
    for (int unsigned b = 0; b < QUEUE_DEPTH; b++) begin
      push_decoder(b);
      dec_pushed++;
    end
    apb_check(ADDR_QUEUE_LEVEL, 32'(QUEUE_DEPTH), "QUEUE_LEVEL with a full decoder queue");
    full = 5'(1 << ERROR_DEC_FULL);
    expected_refusal <= full;
    refused_decoder_push(dec_desc[QUEUE_DEPTH], dec_row_map[QUEUE_DEPTH], full, 32'(QUEUE_DEPTH),
                         "push to a full decoder queue");
    words = dec_desc[QUEUE_DEPTH];
    words.desc1.stride = 8'd4;
    expected_refusal <= full | invalid;
    refused_decoder_push(words, dec_row_map[QUEUE_DEPTH], full | invalid, 32'(QUEUE_DEPTH),
                         "invalid push to a full queue");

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
      if (enc_in[i].event_beat) events++;
    end
    return events;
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

  // power target in percent of the baseline, on the RTL's own counts
  function automatic string power_target_missed();
    longint unsigned limit;
    limit = longint'(plan[PLAN_POWER_LIMIT]);
    if (limit == 0 || 100 * power_enable_rtl <= limit * baseline_enable_rtl) return "";
    return $sformatf("enable ratio %0.2f%% against at most %0d%%",
                     100.0 * real'(power_enable_rtl) / real'(baseline_enable_rtl), limit);
  endfunction

  // end checks of the release cases
  task automatic release_end_checks(inout int unsigned errors, inout int unsigned checks,
                                    output string target_missed);
    target_missed = "";
    if (power_blocks != 0) begin
      checks += plan[PLAN_POWER_LIMIT] != 0 ? 2 : 1;
      if (!power_matched()) begin
        $display("error: enable counts differ from the model's %0d and %0d",
                 plan[PLAN_POWER_ENABLE], plan[PLAN_BASELINE_ENABLE]);
        errors++;
      end
      target_missed = power_target_missed();
      if (target_missed != "") $display("power target missed: %s", target_missed);
    end
    if (races_done != shadow_races) begin
      $display("error: %0d of %0d last status races run", races_done, shadow_races);
      errors++;
    end
    if (framing_seen != framing_expected()) begin
      $display("error: %0d of %0d encoder framing cases seen", framing_seen, framing_expected());
      errors++;
    end
    if (enable_reads_done != enable_reads) begin
      $display("error: %0d of %0d enable counter reads made while decoding", enable_reads_done,
               enable_reads);
      errors++;
    end
  endtask
