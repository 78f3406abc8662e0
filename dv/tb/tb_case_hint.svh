  // beats past the model's last take that an input dropping at once after a reset may have taken
  function automatic logic hint_dropped_after_reset(int unsigned final_beat);
    if (!hint_seeking || hint_pointer < final_beat) return 1'b0;
    for (int unsigned i = final_beat; i < hint_pointer; i++) begin
      if (u_hint_source.hint_in[i].user) return 1'b0;
    end
    return 1'b1;
  endfunction

  // blocks whose first llr beat is bounded, and servo holds to check
  function automatic int unsigned hint_bounds_expected();
    int unsigned blocks;
    blocks = 0;
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (hint_flags(b)[HINT_BOUND]) blocks++;
    end
    return blocks;
  endfunction

  function automatic int unsigned hint_holds_expected();
    int unsigned holds;
    holds = 0;
    for (int unsigned i = 0; i < num_hint; i++) begin
      if (u_hint_source.hint_in[i].marks[MARK_STALL]) holds++;
    end
    return holds;
  endfunction

  // a block with hints loads in as many cycles as the same block without them
  function automatic logic hint_timing_met();
    logic met;
    met = 1'b1;
    for (int unsigned p = 0; p < num_hint_pairs; p++) begin
      int unsigned hinted;
      int unsigned plain;
      int unsigned cycles[2];
      hinted = int'(hint_pairs[p].hinted);
      plain  = int'(hint_pairs[p].plain);
      for (int unsigned i = 0; i < 2; i++) begin
        int unsigned block;
        block = i == 0 ? hinted : plain;
        if (block + 1 >= MAX_BLOCKS || llr_first_cycle[block] == NONE ||
            llr_first_cycle[block+1] == NONE) begin
          cycles[i] = NONE;
        end else begin
          cycles[i] = llr_first_cycle[block+1] - llr_first_cycle[block];
        end
      end
      $display("hint timing: tag %h with hints %0d cycles from its first llr beat to the next block, tag %h without %0d",
               dec_desc[hinted].desc1.tag, cycles[0], dec_desc[plain].desc1.tag, cycles[1]);
      if (cycles[0] == NONE || cycles[0] != cycles[1]) met = 1'b0;
    end
    return met;
  endfunction

  // end checks of the hint input
  task automatic hint_end_checks(inout int unsigned errors, inout int unsigned checks);
    if (hint_holds_checked != hint_holds_expected()) begin
      $display("error: %0d of %0d held hint lists checked", hint_holds_checked,
               hint_holds_expected());
      errors++;
    end
    if (hint_bounds_expected() != 0) begin
      $display("%s: %0d of %0d first llr beats checked against the last beat of their list, %0d needed",
               test_name, hint_bound_checks, hint_bounds_expected(),
               plan[PLAN_HINT_BOUND_MIN] > 1 ? plan[PLAN_HINT_BOUND_MIN] : 1);
      if (hint_bound_checks == 0) begin
        $display("error: no block with hints found a free buffer, the bound was never checked");
        errors++;
      end else if (hint_bound_checks < plan[PLAN_HINT_BOUND_MIN]) begin
        $display("error: %0d first llr beats checked against the last beat of their list, the test needs %0d",
                 hint_bound_checks, plan[PLAN_HINT_BOUND_MIN]);
        errors++;
      end
    end
    if (num_hint_pairs != 0) begin
      checks++;
      if (!hint_timing_met()) begin
        $display("error: a block with hints loads in another number of cycles than without them");
        errors++;
      end
    end
    if (hint_pointer != plan[PLAN_HINT_FINAL] && !hint_dropped_after_reset(plan[PLAN_HINT_FINAL])) begin
      $display("error: %0d hint beats taken at the end, the model takes %0d", hint_pointer,
               plan[PLAN_HINT_FINAL]);
      errors++;
    end
  endtask
