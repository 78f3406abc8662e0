  // clock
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
      reset_row_mid = (llr_in_block && row_only_block(section_start() + llr_blocks_started - 1)) ||
          (dec_out_in_block && row_only_block(out_block));
      reset_third_mid = (llr_in_block && third_block(section_start() + llr_blocks_started - 1)) ||
          (dec_out_in_block && third_block(out_block));
      enc_note_reset_cut();
      $display("%s: reset %0d of %0d at cycle %0d, %s beat %0d, %0d hint beats taken%s", test_name,
               reset_index + 1, num_resets, cycle, stream_name(reset_stream), reset_beat, hint_pointer,
               psel ? ", apb access cut" : "");
      if (hint_pointer != hint_limit) begin
        $display("error: reset with %0d hint beats taken, the model resets at %0d", hint_pointer,
                 hint_limit);
        hint_errors++;
      end

      // blocks and beats after the reset, then the next trigger
      first_after_reset = reset_table[reset_index].dec_first;
      enc_first_after_reset = reset_table[reset_index].enc_first;
      reset_tail = reset_table[reset_index].tail;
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
        llr_in_block <= !s_llr_tlast && !llr_in[llr_pointer].kind[KIND_END] &&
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
