  // row length of the block that a frame belongs to
  function automatic int unsigned frame_line_length(int unsigned block);
    return line_n(dec_desc[block].desc0.row_code, dec_desc[block].desc0.row_short);
  endfunction

  // The read channel's next round of a block, lane by lane: the channel value
  // as the formatter takes it plus the returned value, saturated, with the
  // erasure bit and the lanes past the end of a line zero.
  function automatic logic [RET_W-1:0] next_round_beat(logic [RET_W-1:0] channel,
                                                       logic [RET_W-1:0] returned,
                                                       int unsigned beat, int unsigned length);
    logic [RET_W-1:0] formed;
    int unsigned per_line;
    per_line = (length + 15) / 16;
    formed = '0;
    for (int unsigned lane = 0; lane < 16; lane++) begin
      int value;
      if (16 * (beat % per_line) + lane >= length) continue;
      value = channel[8*lane+7] ? 0 : int'($signed(channel[8*lane+:7]));
      if (value > LLR_MAX) value = LLR_MAX;
      if (value < -LLR_MAX) value = -LLR_MAX;
      value += int'($signed(returned[8*lane+:7]));
      if (value > LLR_MAX) value = LLR_MAX;
      if (value < -LLR_MAX) value = -LLR_MAX;
      formed[8*lane+:8] = {1'b0, 7'(value)};
    end
    return formed;
  endfunction

  // end checks of the return cases
  task automatic return_end_checks(inout int unsigned errors);
    if (plan[PLAN_RET_LOOP][0]) begin
      $display("%s: %0d beats of later rounds formed from return frames", test_name, loop_beats);
      if (loop_beats == 0) begin
        $display("error: no round of the loop was formed");
        errors++;
      end
    end
    if (ret_hold_frame != NONE && !ret_hold_done) begin
      $display("error: the return output was never held");
      errors++;
    end
    if (dec_holds_done != dec_holds) begin
      $display("error: %0d of %0d decoded output holds made", dec_holds_done, dec_holds);
      errors++;
    end
  endtask
