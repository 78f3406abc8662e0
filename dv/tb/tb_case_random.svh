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

  // the next encoder block waits for the llr source
  function automatic logic encoder_gated();
    return enc_queue_model == 0 && enc_pushed < enc_section_end &&
        enc_push_delay[enc_pushed].llr_gate && !enc_push_delay[enc_pushed].early &&
        !encoder_push_due(enc_pushed);
  endfunction

  // Pushes to full queues, with both sources held before their next first
  // beat and no start marker held, so that no descriptor leaves a queue
  // meanwhile. An invalid push to each queue comes first, and the push to a
  // full queue has an invalid field in about half of the cases.
  task automatic full_push();
    logic [ 31:0] resets_at_start;
    queue_level_t level;
    logic [  4:0] refused;
    logic [  4:0] bits;
    dec_desc_words_t words;
    logic [ROW_MAP_W-1:0] map;
    enc_desc_words_t encoder_words;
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
    level   = register_value(ADDR_QUEUE_LEVEL);

    // invalid pushes
    refused = '0;
    if (num_dec_blocks != 0) begin
      bits = 5'(1 << ERROR_DEC_INVALID);
      if (level.dec == 3'(QUEUE_DEPTH)) bits[ERROR_DEC_FULL] = 1'b1;
      expected_refusal <= bits;
      push_decoder_words(invalid_decoder_words(dec_desc[0], $urandom_range(8)), dec_row_map[0]);
      expected_refusal <= '0;
      refused |= bits;
    end
    if (num_enc_blocks != 0) begin
      bits = 5'(1 << ERROR_ENC_INVALID);
      if (level.enc == 3'(QUEUE_DEPTH)) bits[ERROR_ENC_FULL] = 1'b1;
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
    while (level.dec < 3'(QUEUE_DEPTH) && dec_pushed < dec_section_end) begin
      push_decoder(dec_pushed);
      dec_pushed++;
      level.dec++;
    end
    while (level.enc < 3'(QUEUE_DEPTH) && enc_pushed < enc_section_end &&
           enc_push_delay[enc_pushed] == NONE) begin
      push_encoder(enc_pushed);
      enc_pushed++;
      level.enc++;
    end

    // one more push to each full queue
    refused = '0;
    if (level.dec == 3'(QUEUE_DEPTH)) begin
      bits  = 5'(1 << ERROR_DEC_FULL);
      words = dec_desc[dec_pushed%num_dec_blocks];
      map   = dec_row_map[dec_pushed%num_dec_blocks];
      if ($urandom_range(1) == 1) begin
        words = invalid_decoder_words(words, $urandom_range(8));
        bits[ERROR_DEC_INVALID] = 1'b1;
      end
      expected_refusal <= bits;
      push_decoder_words(words, map);
      expected_refusal <= '0;
      dec_full_refusals++;
      refused |= bits;
    end
    if (level.enc == 3'(QUEUE_DEPTH)) begin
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

  // end checks of the random and throughput tests
  task automatic random_end_checks(inout int unsigned errors, inout int unsigned checks);
    if (plan[PLAN_MEASURE_FIRST] != NONE) begin
      checks++;
      if (!throughput_met()) begin
        $display("error: throughput target missed");
        errors++;
      end
    end
    if (full_pushes_done != full_pushes) begin
      $display("error: %0d of %0d pushes to a full queue made", full_pushes_done, full_pushes);
      errors++;
    end
    if (percent_period != 0 || read_period != 0 || full_pushes != 0) begin
      $display(
          "%s: %0d random register accesses, %0d pushes to a full queue, %0d delayed encoder pushes",
          test_name, random_reads_done, full_pushes_done, delayed_pushes);
    end
  endtask
