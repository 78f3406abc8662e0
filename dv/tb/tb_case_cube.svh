  // enc_flags.hex
  typedef struct packed {
    logic [30:0] reserved_31;
    logic no_drain;
  } enc_flags_record_t;

  enc_flags_record_t enc_flags[MAX_BLOCKS];
  int unsigned enc_no_drain_checks;
  int unsigned enc_no_drain_errors;

  // enc_flags.hex is optional, and a test without it marks no encoder block
  initial begin
    int file;
    enc_no_drain_checks = 0;
    enc_no_drain_errors = 0;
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

  function automatic int unsigned enc_no_drain_blocks();
    int unsigned count;
    count = 0;
    for (int unsigned b = 0; b < num_enc_blocks; b++) begin
      if (enc_flags[b].no_drain) count++;
    end
    return count;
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
    marked = enc_no_drain_blocks();
    if (marked == 0) return;
    $display("%s: %0d of %0d marked encoder blocks seen starting, %0d at or after the last beat ahead",
             test_name, enc_no_drain_checks, marked, enc_no_drain_errors);
    checks += enc_no_drain_checks;
    errors += enc_no_drain_errors;
    if (enc_no_drain_checks != marked) begin
      $display("error: %0d of %0d marked encoder blocks seen starting", enc_no_drain_checks, marked);
      errors++;
    end
  endtask
