  // hint input rules and the pairing of lists with blocks
  logic hint_taken;
  logic hint_seeking;
  logic hint_holding_previous;
  int unsigned hint_checks;
  int unsigned hint_last_cycle;
  logic hint_last_room;
  int unsigned hint_bound_checks;
  int unsigned hint_hold_cycles;
  int unsigned hint_hold_stalled;
  int unsigned hint_holds_checked;
  int unsigned no_drain_checks;
  int unsigned llr_first_cycle[MAX_BLOCKS];
  int unsigned llr_end_cycle;
  int unsigned llr_head_block;

  initial begin
    hint_errors = 0;
    hint_checks = 0;
    hint_last_cycle = 0;
    hint_last_room = 1'b0;
    hint_bound_checks = 0;
    hint_hold_cycles = 0;
    hint_hold_stalled = 0;
    hint_holds_checked = 0;
    no_drain_checks = 0;
    hint_records_left = 0;
    hint_seeking = 1'b0;
    hint_holding_previous = 1'b0;
    llr_end_cycle = 0;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) llr_first_cycle[b] = NONE;
  end

  assign hint_taken = s_hint_tvalid && s_hint_tready;
  assign llr_head_block = section_start() + llr_blocks_started;

  // every hint beat that the design takes for a block lies before its first
  // llr beat, and no later one
  task automatic check_hint_pairing(int unsigned block, string when);
    if (hint_end(block) == NONE || hint_seeking) return;
    hint_checks++;
    if (hint_pointer !== hint_end(block)) begin
      $display("error: cycle %0d tag %h %s with %0d hint beats taken, the model has %0d", cycle,
               dec_desc[block].desc1.tag, when, hint_pointer, hint_end(block));
      hint_errors++;
    end
  endtask

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      hint_records_left <= 0;
      hint_seeking <= reset_taken;
    end else if (hint_taken) begin
      hint_last_cycle <= cycle;

      // at most one block held in the three buffers, so that one is surely free
      hint_last_room <= llr_blocks_started <= dec_blocks_done + 1;
      if (s_hint_tuser) begin
        hint_records_left <= int'(header_records(s_hint_tdata));
        hint_seeking <= 1'b0;
      end else if (hint_records_left != 0) begin
        hint_records_left <= hint_records_left - 1;
      end
    end

    // After a reset the rules wait for the next header, because the model
    // counts the beats dropped before it in the take of the next list.
    if (tb_rst_n && !ports_closed && !hint_seeking) begin
      if (s_hint_tready && llr_in_block && !llr_marker_held) begin
        $display("error: cycle %0d s_hint_tready high while a block loads", cycle);
        hint_errors++;
      end else if (s_hint_tready && !llr_in_block && !llr_marker_held &&
                   (dec_queue_model == 0 || !hint_enabled(llr_head_block))) begin
        $display("error: cycle %0d s_hint_tready high without a block with hints at the head of the queue",
                 cycle);
        hint_errors++;
      end
    end

    // the first llr beat of a block, or the rise of s_llr_tready for a held start marker
    if (tb_rst_n && llr_first_taken && !llr_marker_cuts) begin
      check_hint_pairing(llr_head_block, "started");
      if (hint_flags(llr_head_block)[HINT_BOUND] && hint_last_room) begin
        hint_bound_checks++;
        if (cycle - hint_last_cycle > HINT_FIRST_BEAT_BOUND) begin
          $display("error: tag %h first llr beat %0d cycles after the last beat of its list",
                   dec_desc[llr_head_block].desc1.tag, cycle - hint_last_cycle);
          hint_errors++;
        end
      end
    end
    if (tb_rst_n && dec_late_take) check_hint_pairing(llr_head_block - 1, "took its held start marker");

    // A marked block starts while the block ahead of it is still on its way.
    // A first beat taken at the edge of the last status beat ahead counts as
    // a drain, because a unit that waits for the block ahead to empty can
    // still take it at that edge.
    if (tb_rst_n && llr_first_taken && !llr_marker_cuts && llr_head_block < num_dec_blocks &&
        dec_flags[llr_head_block][FLAG_NO_DRAIN]) begin
      no_drain_checks <= no_drain_checks + 1;
      if (out_block + 32'(m_dec_tvalid && m_dec_tready && m_dec_tlast) >= llr_head_block) begin
        $display("error: cycle %0d tag %h started at or after the last beat of the block ahead of it",
                 cycle, dec_desc[llr_head_block].desc1.tag);
        queue_errors <= queue_errors + 1;
      end
    end
    if (tb_rst_n && llr_first_taken && llr_head_block < MAX_BLOCKS) begin
      llr_first_cycle[llr_head_block] <= cycle;
    end
    if (tb_rst_n && s_llr_tvalid && s_llr_tready && (s_llr_tlast || llr_beat.kind[KIND_END])) begin
      llr_end_cycle <= cycle;
    end

    // a servo that holds its list back must stall the llr input
    hint_holding_previous <= hint_holding;
    if (!tb_rst_n) begin
      hint_hold_cycles  <= 0;
      hint_hold_stalled <= 0;
    end else if (hint_holding && hint_marks[MARK_STALL]) begin
      hint_hold_cycles <= hint_hold_cycles + 1;
      if (s_llr_tvalid && !s_llr_tready) hint_hold_stalled <= hint_hold_stalled + 1;
    end else if (hint_holding_previous && hint_marks[MARK_STALL]) begin
      $display("%s: hint beat %0d held for %0d cycles, llr input stalled in %0d of them", test_name,
               hint_pointer, hint_hold_cycles, hint_hold_stalled);
      hint_holds_checked <= hint_holds_checked + 1;
      if (hint_hold_stalled < hint_hold_cycles / 2) begin
        $display("error: the llr input did not stall behind the held hint list");
        hint_errors++;
      end
      hint_hold_cycles  <= 0;
      hint_hold_stalled <= 0;
    end
  end

  function automatic int unsigned no_drain_blocks();
    int unsigned count;
    count = 0;
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (dec_flags[b][FLAG_NO_DRAIN]) count++;
    end
    return count;
  endfunction

  // The next block's list lies past the beat at which the hint source stops
  // before the next reset, so the input holds the llr source until then, also
  // for beats that it will drop.
  function automatic logic llr_held_by_hints();
    int unsigned block;
    block = section_start() + llr_blocks_started;
    return hint_enabled(block) && hint_pointer >= hint_limit &&
        (hint_end(block) == NONE || hint_pointer < hint_end(block));
  endfunction

  // ready rules of the input ports, checked where a test asks for them
  always @(posedge clk) begin
    if (queue_checks && tb_rst_n && !ports_closed) begin
      if (!llr_in_block && dec_queue_model == 0 && s_llr_tready) begin
        $display("error: cycle %0d s_llr_tready high between blocks with the decoder queue empty",
                 cycle);
        queue_errors <= queue_errors + 1;
      end
      if (llr_in_block && !llr_marker_held && !s_llr_tready) begin
        $display("error: cycle %0d s_llr_tready low within a block", cycle);
        queue_errors <= queue_errors + 1;
      end

      // a held start marker
      if (llr_marker_held && s_llr_tready && llr_hold_cycles == 0) begin
        $display("error: cycle %0d s_llr_tready high right after a start marker inside a block",
                 cycle);
        queue_errors <= queue_errors + 1;
      end
      if (dec_late_take && dec_queue_model == 0) begin
        $display("error: cycle %0d s_llr_tready rose for a held start marker, queue empty", cycle);
        queue_errors <= queue_errors + 1;
      end
      if (llr_marker_cuts && s_llr_tlast) begin
        $display("error: cycle %0d start marker with tlast inside a block, not timed", cycle);
        queue_errors <= queue_errors + 1;
      end
      if (!enc_in_in_block && enc_queue_model == 0 && s_enc_tready) begin
        $display("error: cycle %0d s_enc_tready high between blocks with the encoder queue empty",
                 cycle);
        queue_errors <= queue_errors + 1;
      end
    end
  end
