  // enc_flags.hex
  typedef struct packed {
    logic [29:0] reserved_31;
    logic reset_cut;
    logic no_drain;
  } enc_flags_record_t;

  enc_flags_record_t enc_flags[MAX_BLOCKS];
  int unsigned enc_no_drain_checks;
  int unsigned enc_no_drain_errors;
  int unsigned enc_reset_cuts;

  // enc_flags.hex is optional, and a test without it marks no encoder block
  initial begin
    int file;
    enc_no_drain_checks = 0;
    enc_no_drain_errors = 0;
    enc_reset_cuts = 0;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) enc_flags[b] = '0;
    wait (started);
    file = $fopen({case_folder, "/enc_flags.hex"}, "r");
    if (file != 0) begin
      $fclose(file);
      for (int unsigned b = 0; b < MAX_BLOCKS; b++) enc_flags[b] = 'x;
      $readmemh({case_folder, "/enc_flags.hex"}, enc_flags);
      if ($isunknown(enc_flags[num_enc_blocks != 0 ? num_enc_blocks - 1 : 0]))
        fail_now("encoder block flags incomplete");
    end
  end

  function automatic int unsigned enc_block_at(int unsigned beat);
    for (int unsigned b = 0; b < num_enc_blocks; b++) begin
      if (enc_in_start(b) == beat) return b;
    end
    return num_enc_blocks;
  endfunction

  function automatic int unsigned enc_block_holding(int unsigned beat);
    int unsigned block;
    block = num_enc_blocks;
    for (int unsigned b = 0; b < num_enc_blocks; b++) begin
      if (enc_in_start(b) <= beat) block = b;
    end
    return block;
  endfunction

  function automatic int unsigned enc_no_drain_blocks();
    int unsigned count;
    count = 0;
    for (int unsigned b = 0; b < num_enc_blocks; b++) begin
      if (enc_flags[b].no_drain) count++;
    end
    return count;
  endfunction

  function automatic int unsigned enc_reset_cut_blocks();
    int unsigned count;
    count = 0;
    for (int unsigned b = 0; b < num_enc_blocks; b++) begin
      if (enc_flags[b].reset_cut) count++;
    end
    return count;
  endfunction

  // Called by the reset sequence before it moves the pointers to the blocks
  // after the reset, so that the blocks in flight are still those it cuts.
  function automatic void enc_note_reset_cut();
    int unsigned input_block;
    int unsigned output_block;
    input_block = enc_in_in_block && enc_in_pointer != 0 ? enc_block_holding(enc_in_pointer - 1) :
        num_enc_blocks;
    output_block = enc_out_in_block ? enc_out_index() : num_enc_blocks;
    if (input_block < num_enc_blocks && enc_flags[input_block].reset_cut) begin
      $display("%s: reset with %0d of %0d input beats of encoder tag %h taken", test_name,
               enc_in_pointer - enc_in_start(input_block), int'(enc_block[input_block].in_count),
               enc_desc[input_block].desc1.tag);
      enc_reset_cuts++;
    end
    if (output_block < num_enc_blocks && enc_flags[output_block].reset_cut) begin
      $display("%s: reset with %0d of %0d output beats of encoder tag %h sent", test_name,
               enc_out_pointer - enc_out_start(output_block), int'(enc_block[output_block].out_count),
               enc_desc[output_block].desc1.tag);
      enc_reset_cuts++;
    end
  endfunction

  // A marked encoder block starts while the block ahead of it is still on its
  // way. A first beat taken at the edge of the last output beat ahead counts
  // as a drain, because a unit that waits for the block ahead to empty can
  // still take it at that edge.
  always @(posedge clk) begin
    int unsigned block;
    if (tb_rst_n && enc_first_taken) begin
      block = enc_block_at(enc_in_pointer);
      if (block < num_enc_blocks && enc_flags[block].no_drain) begin
        enc_no_drain_checks <= enc_no_drain_checks + 1;
        if (enc_out_index() + 32'(m_enc_tvalid && m_enc_tready && m_enc_tlast) >= block) begin
          $display("error: cycle %0d encoder tag %h started at or after the last beat of the block ahead of it",
                   cycle, enc_desc[block].desc1.tag);
          enc_no_drain_errors <= enc_no_drain_errors + 1;
        end
      end
    end
  end

  // end checks of the 3D cases
  task automatic cube_end_checks(inout int unsigned errors, inout int unsigned checks);
    int unsigned marked;
    int unsigned cut;
    llr_hold_end_checks(errors, checks);
    marked = enc_no_drain_blocks();
    cut = enc_reset_cut_blocks();
    if (marked != 0) begin
      $display("%s: %0d of %0d marked encoder blocks seen starting, %0d at or after the last beat ahead",
               test_name, enc_no_drain_checks, marked, enc_no_drain_errors);
      checks += enc_no_drain_checks;
      errors += enc_no_drain_errors;
      if (enc_no_drain_checks != marked) begin
        $display("error: %0d of %0d marked encoder blocks seen starting", enc_no_drain_checks, marked);
        errors++;
      end
    end
    if (cut != 0) begin
      $display("%s: %0d of %0d encoder blocks cut by a reset as marked", test_name, enc_reset_cuts, cut);
      checks += enc_reset_cuts;
      if (enc_reset_cuts != cut) begin
        $display("error: %0d of %0d marked encoder blocks cut by a reset", enc_reset_cuts, cut);
        errors++;
      end
    end
  endtask

  // llr_hold.hex
  typedef struct packed {
    logic timed;
    logic [30:0] cycles;
  } llr_hold_record_t;

  llr_hold_record_t llr_hold_table[MAX_BLOCKS];
  int unsigned llr_hold_block;
  int unsigned llr_hold_count;
  int unsigned llr_hold_queued;
  int unsigned llr_hold_waiting;
  int unsigned llr_hold_empty_cycle;
  int unsigned llr_hold_busy_cycle;
  logic llr_hold_no_descriptor;
  logic llr_hold_no_buffer;
  logic llr_hold_excused;
  int unsigned llr_hold_checks;
  int unsigned llr_hold_errors;
  int unsigned llr_hold_required;

  assign llr_hold_excused = llr_hold_no_descriptor || llr_hold_no_buffer;

  // llr_hold.hex is optional, and a test without it times no hold
  initial begin
    int file;
    llr_hold_block = NONE;
    llr_hold_count = 0;
    llr_hold_queued = 0;
    llr_hold_waiting = 0;
    llr_hold_empty_cycle = NONE;
    llr_hold_busy_cycle = NONE;
    llr_hold_no_descriptor = 1'b0;
    llr_hold_no_buffer = 1'b0;
    llr_hold_checks = 0;
    llr_hold_errors = 0;
    llr_hold_required = 0;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) llr_hold_table[b] = '0;
    wait (started);
    file = $fopen({case_folder, "/llr_hold.hex"}, "r");
    if (file != 0) begin
      $fclose(file);
      for (int unsigned b = 0; b < MAX_BLOCKS; b++) llr_hold_table[b] = 'x;
      $readmemh({case_folder, "/llr_hold.hex"}, llr_hold_table);
      if ($isunknown(llr_hold_table[num_dec_blocks != 0 ? num_dec_blocks - 1 : 0]))
        fail_now("llr hold table incomplete");
    end
  end

  function automatic int unsigned llr_hold_blocks(logic timed_only);
    int unsigned count;
    count = 0;
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (llr_hold_table[b].cycles != 0 && (llr_hold_table[b].timed || !timed_only)) count++;
    end
    return count;
  endfunction

  // The hold is timed from the beat that ends a block, or from the start
  // marker that cuts it, to the rise of s_llr_tready. It may run longer only
  // when, at the expected rise or in the LLR_HOLD_SLACK cycles before it, the
  // next block had no descriptor queued or every buffer was taken, because
  // the copies of the queue and of the buffers see a change a few edges
  // before the input unit does. A held marker still counts in the queue copy,
  // and the block of a marker without tlast holds no buffer yet.
  localparam int unsigned LLR_HOLD_SLACK = 4;

  always @(posedge clk) begin
    int unsigned block;
    logic empty;
    logic busy;
    empty = dec_queue_model < llr_hold_queued;
    busy = llr_blocks_started >= dec_blocks_done + llr_hold_waiting + 3;
    if (!tb_rst_n) begin
      llr_hold_block <= NONE;
    end else if (s_llr_tvalid && s_llr_tready && (llr_beat.kind[KIND_END] || llr_marker_cuts)) begin
      block = (llr_marker_cuts || !s_llr_tuser) ? llr_head_block - 1 : llr_head_block;
      llr_hold_block <= block < num_dec_blocks && llr_hold_table[block].cycles != 0 ? block : NONE;
      llr_hold_count <= 0;
      llr_hold_queued <= 1 + 32'(llr_marker_cuts && s_llr_tlast);
      llr_hold_waiting <= 32'(llr_marker_cuts && !s_llr_tlast);
      llr_hold_empty_cycle <= NONE;
      llr_hold_busy_cycle <= NONE;
      llr_hold_no_descriptor <= 1'b0;
      llr_hold_no_buffer <= 1'b0;
    end else if (llr_hold_block != NONE && !s_llr_tready) begin
      llr_hold_count <= llr_hold_count + 1;
      if (empty) llr_hold_empty_cycle <= cycle;
      if (busy) llr_hold_busy_cycle <= cycle;
      if (llr_hold_count == llr_hold_table[llr_hold_block].cycles) begin
        llr_hold_no_descriptor <= empty ||
            (llr_hold_empty_cycle != NONE && cycle - llr_hold_empty_cycle <= LLR_HOLD_SLACK);
        llr_hold_no_buffer <= busy ||
            (llr_hold_busy_cycle != NONE && cycle - llr_hold_busy_cycle <= LLR_HOLD_SLACK);
      end
    end else if (llr_hold_block != NONE) begin
      $display("%s: tag %h s_llr_tready low for %0d cycles after its last beat, %0d expected%s", test_name,
               dec_desc[llr_hold_block].desc1.tag, llr_hold_count, llr_hold_table[llr_hold_block].cycles,
               llr_hold_no_descriptor ? ", waiting for a descriptor" :
               llr_hold_no_buffer ? ", waiting for a buffer" : "");
      if (llr_hold_count < llr_hold_table[llr_hold_block].cycles) begin
        $display("error: cycle %0d tag %h s_llr_tready rose %0d cycles early", cycle,
                 dec_desc[llr_hold_block].desc1.tag, llr_hold_table[llr_hold_block].cycles - llr_hold_count);
        llr_hold_errors <= llr_hold_errors + 1;
      end else if (llr_hold_count > llr_hold_table[llr_hold_block].cycles && !llr_hold_excused) begin
        $display("error: cycle %0d tag %h s_llr_tready rose %0d cycles late", cycle,
                 dec_desc[llr_hold_block].desc1.tag, llr_hold_count - llr_hold_table[llr_hold_block].cycles);
        llr_hold_errors <= llr_hold_errors + 1;
      end
      if (!llr_hold_excused) begin
        llr_hold_checks <= llr_hold_checks + 1;
        if (llr_hold_table[llr_hold_block].timed) llr_hold_required <= llr_hold_required + 1;
      end
      llr_hold_block <= NONE;
    end
  end

  // every hold marked in llr_hold.hex must be timed without a wait
  task automatic llr_hold_end_checks(inout int unsigned errors, inout int unsigned checks);
    int unsigned listed;
    int unsigned marked;
    listed = llr_hold_blocks(1'b0);
    marked = llr_hold_blocks(1'b1);
    if (listed == 0) return;
    $display("%s: %0d of %0d llr input holds timed, %0d of %0d marked, %0d off the expected length",
             test_name, llr_hold_checks, listed, llr_hold_required, marked, llr_hold_errors);
    checks += llr_hold_checks;
    errors += llr_hold_errors;
    if (llr_hold_required != marked) begin
      $display("error: %0d of %0d marked llr input holds timed", llr_hold_required, marked);
      errors++;
    end
  endtask
