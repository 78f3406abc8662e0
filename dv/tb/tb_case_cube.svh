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
