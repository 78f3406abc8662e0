  // apb driver, which gives up an access that a reset cuts
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    int unsigned waited;
    int unsigned taken_at_start;

    taken_at_start = resets_done;
    apb_aborted = 1'b0;
    read_data = '0;
    error = 1'b0;

    // no access starts while rst_n is low, so a sequence cut by a reset ends there
    if (rst_n !== 1'b1) begin
      psel <= 1'b0;
      penable <= 1'b0;
      apb_aborted = 1'b1;
      return;
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      if (resets_done != taken_at_start) begin
        psel <= 1'b0;
        penable <= 1'b0;
        apb_aborted = 1'b1;
        return;
      end
      @(posedge clk);
      waited++;
    end while (!pready && waited < 1000);
    if (resets_done != taken_at_start) begin
      psel <= 1'b0;
      penable <= 1'b0;
      apb_aborted = 1'b1;
      return;
    end
    if (!pready) fail_now($sformatf("pready missing for address %h", address));

    // values before this edge's updates, which the register read must match
    read_dec_done = dec_done_register;
    read_enc_done = enc_done_register;
    read_dec_level = dec_level_register - 32'(dec_late_take);
    read_enc_level = enc_level_register;
    read_irq_status = irq_status_model;
    read_error = error_model;
    read_ret_done = ret_done_register;
    read_data = prdata;
    error = pslverr;

    // psel drops only when the bus goes idle, because a second nonblocking
    // write of psel in the same time step is lost in one of the simulators
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] ignored;
    logic error;
    apb_access(1'b1, address, data, ignored, error);
    if (!apb_aborted && error !== 1'b0) begin
      $display("error: pslverr on write of %h to %h", data, address);
      apb_errors++;
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, '0, data, error);
    if (!apb_aborted && error !== 1'b0) begin
      $display("error: pslverr on read of %h", address);
      apb_errors++;
    end
  endtask

  task automatic apb_check(input logic [11:0] address, input logic [31:0] expected,
                           input string what);
    logic [31:0] data;
    apb_read(address, data);
    if (apb_aborted) return;
    apb_checks++;
    if (data !== expected) begin
      $display("error: %s (%h) read %h, expected %h", what, address, data, expected);
      apb_errors++;
    end
  endtask

  // A row-only descriptor takes its row map first. Any other descriptor
  // leaves the staging map as the last row-only push wrote it, which the
  // design must ignore.
  task automatic push_decoder_words(input dec_desc_words_t words, input logic [ROW_MAP_W-1:0] map);
    logic [4:0][APB_DATA_W-1:0] registers;
    registers = {words.desc4, words.desc3, words.desc2, words.desc1, words.desc0};
    if (words.desc0.row_only) begin
      for (int unsigned w = 0; w < ROW_MAP_WORDS; w++) begin
        apb_write(ADDR_DEC_ROW_MAP + 12'(4 * w), map[32*w+:32]);
        if (apb_aborted) return;
      end
      row_map_readback(map);
      if (apb_aborted) return;
    end
    for (int unsigned w = 0; w < 5; w++) begin
      apb_write(ADDR_DEC_DESC0 + 12'(4 * w), registers[w]);
      if (apb_aborted) return;
    end
    apb_write(ADDR_DEC_PUSH, '0);
  endtask

  task automatic push_encoder_words(input enc_desc_words_t words);
    apb_write(ADDR_ENC_DESC0, words.desc0);
    if (apb_aborted) return;
    apb_write(ADDR_ENC_DESC0 + 12'h4, words.desc1);
    if (apb_aborted) return;
    apb_write(ADDR_ENC_PUSH, '0);
  endtask

  task automatic push_decoder(int unsigned block);
    push_decoder_words(dec_desc[block], dec_row_map[block]);
  endtask

  task automatic push_encoder(int unsigned block);
    push_encoder_words(enc_desc[block]);
  endtask

  // last status record against the status beats of the last block that the
  // registers held when LAST_STATUS0 was read, or zero before the first block
  task automatic check_record(input string what, output int unsigned done);
    logic [31:0] data;
    logic [63:0] beat;
    int unsigned block;
    done  = 0;
    block = 0;
    for (int unsigned w = 0; w < LAST_STATUS_WORDS; w++) begin
      apb_read(ADDR_LAST_STATUS + 12'(4 * w), data);
      if (apb_aborted) return;
      if (w == 0) begin
        done  = read_dec_done;
        block = (reset_taken ? first_after_reset : 0) + done - 1;
      end
      if (w == 5 && race_armed) race_release <= 1'b1;
      beat = '0;
      if (done != 0 && w / 2 < status_count(block)) beat = dec_out[status_start(block)+w/2].data;
      apb_checks++;
      if (data !== beat[32*(w%2)+:32]) begin
        $display("error: %sLAST_STATUS%0d of tag %h read %h, expected %h", what, w,
                 done == 0 ? 16'h0 : dec_desc[block].desc1.tag, data, beat[32*(w%2)+:32]);
        apb_errors++;
      end
    end
  endtask

  task automatic check_last_status();
    int unsigned done;
    check_record("", done);
    if (!apb_aborted) status_checked = done;
  endtask

  // first decoder block since the last reset, where the counters start again
  function automatic int unsigned section_start();
    return reset_taken ? first_after_reset : 0;
  endfunction

  // model enable counts of the first count decoded blocks from there, from their status beats
  function automatic longint unsigned model_enable(int unsigned count);
    longint unsigned sum;
    int unsigned first;
    sum   = 0;
    first = section_start();
    for (int unsigned b = first; b < first + count && b < num_dec_blocks; b++) begin
      sum += longint'(status_beat2(b).enable_cycles);
    end
    return sum;
  endfunction

  // STAT_ENABLE_LO, then STAT_ENABLE_HI, which must return bits 63:32 held at the LO read
  task automatic enable_pair_read();
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned lower;
    longint unsigned upper;
    longint unsigned value;
    lower = model_enable(dec_blocks_done);
    apb_read(ADDR_STAT + 12'(4 * STAT_ENABLE_LO), low);
    if (apb_aborted) return;
    upper = model_enable(llr_blocks_started);
    apb_read(ADDR_STAT + 12'(4 * STAT_ENABLE_HI), high);
    if (apb_aborted) return;
    apb_checks++;
    value = {high, low};
    $display("enable counter read %0d while decoding, model bounds %0d to %0d", value, lower,
             upper);
    if (value < lower || value > upper || value < enable_previous) begin
      $display("error: STAT_ENABLE pair %0d outside %0d to %0d or below the previous read %0d",
               value, lower, upper, enable_previous);
      apb_errors++;
    end
    if (lower[63:32] == upper[63:32] && high !== upper[63:32]) begin
      $display("error: STAT_ENABLE_HI read %h, expected %h", high, upper[63:32]);
      apb_errors++;
    end
    enable_previous = value;
  endtask

  // status beat 0 fields that the statistics sum
  typedef enum {
    SUM_HALF_ITERS,
    SUM_CORRECTED_BITS,
    SUM_FRAMING
  } status_sum_e;

  // sums of status beat 0 fields over the first count decoded blocks since the last reset
  function automatic longint unsigned model_sum(int unsigned count, status_sum_e field);
    longint unsigned sum;
    int unsigned first;
    status_beat0_t beat;
    sum   = 0;
    first = section_start();
    for (int unsigned b = first; b < first + count && b < num_dec_blocks; b++) begin
      beat = status_beat0(b);
      case (field)
        SUM_HALF_ITERS: sum += longint'(beat.half_iters);
        SUM_CORRECTED_BITS: sum += longint'(beat.corrected_bits);
        default: sum += longint'(beat.framing_error);
      endcase
    end
    return sum;
  endfunction

  // failed blocks among the first count decoded since the last reset
  function automatic int unsigned model_failed(int unsigned count);
    int unsigned blocks;
    int unsigned first;
    blocks = 0;
    first  = section_start();
    for (int unsigned b = first; b < first + count && b < num_dec_blocks; b++) begin
      if (status_failed(status_beat0(b))) blocks++;
    end
    return blocks;
  endfunction

  // blocks with a hinted position among the first count decoded since the last reset
  function automatic int unsigned model_hinted(int unsigned count);
    int unsigned blocks;
    int unsigned first;
    blocks = 0;
    first  = section_start();
    for (int unsigned b = first; b < first + count && b < num_dec_blocks; b++) begin
      if (status_beat2(b).hinted_count != 0) blocks++;
    end
    return blocks;
  endfunction

  // register value in the access cycle of the last read
  function automatic logic [31:0] register_value(logic [11:0] address);
    queue_level_t level;
    level = '0;
    level.enc = QUEUE_LEVEL_W'(read_enc_level);
    level.dec = QUEUE_LEVEL_W'(read_dec_level);
    case (address)
      ADDR_QUEUE_LEVEL: return level;
      ADDR_ERROR: return {27'd0, read_error};
      ADDR_IRQ_STATUS: return {28'd0, read_irq_status};
      ADDR_STAT: return read_dec_done;
      ADDR_STAT + 12'h4: return model_failed(read_dec_done);
      ADDR_STAT + 12'h8: return read_enc_done;
      ADDR_STAT + 12'hc: return 32'(model_sum(read_dec_done, SUM_HALF_ITERS));
      ADDR_STAT + 12'h10: return 32'(model_sum(read_dec_done, SUM_CORRECTED_BITS));
      ADDR_STAT + 12'h14: return 32'(model_sum(read_dec_done, SUM_FRAMING));
      ADDR_STAT_RETURNED: return read_ret_done;
      ADDR_STAT_HINTED: return model_hinted(read_dec_done);
      default: return 'x;
    endcase
  endfunction

  // a register against the testbench's view of it at the read
  task automatic check_now(input logic [11:0] address, input string what);
    logic [31:0] data;
    logic [31:0] expected;
    apb_read(address, data);
    if (apb_aborted) return;
    expected = register_value(address);
    apb_checks++;
    if (data !== expected) begin
      $display("error: cycle %0d %s read %h, expected %h", cycle, what, data, expected);
      apb_errors++;
    end
  endtask

  // refused pushes at the top level, with the streams still held back
  task automatic expect_error(input logic [4:0] bits, input string what);
    logic [31:0] data;
    apb_read(ADDR_ERROR, data);
    apb_checks++;
    if (data !== {27'd0, bits}) begin
      $display("error: ERROR after %s read %h, expected %h", what, data, bits);
      apb_errors++;
    end
    if (data[ERROR_DEC_FULL]) dec_full_refusals++;
    if (data[ERROR_ENC_FULL]) enc_full_refusals++;
    if (data[ERROR_DEC_INVALID] || data[ERROR_ENC_INVALID]) invalid_refusals++;
    check_now(ADDR_IRQ_STATUS, {"IRQ_STATUS after ", what});
    apb_write(ADDR_ERROR, 32'h1f);
    apb_write(ADDR_IRQ_STATUS, 32'(1 << IRQ_ERROR));
    apb_check(ADDR_ERROR, '0, {"ERROR cleared after ", what});
  endtask

  task automatic refused_decoder_push(input dec_desc_words_t words, input logic [ROW_MAP_W-1:0] map,
                                      input logic [4:0] bits, input logic [31:0] level,
                                      input string what);
    push_decoder_words(words, map);

    // set and cleared with nonblocking writes so that the push edge sees a settled value
    apb_check(ADDR_QUEUE_LEVEL, level, {"QUEUE_LEVEL after ", what});
    expected_refusal <= '0;
    expect_error(bits, what);
  endtask

  task automatic refused_encoder_push(input enc_desc_words_t words, input logic [4:0] bits,
                                      input logic [31:0] level, input string what);
    push_encoder_words(words);

    // set and cleared with nonblocking writes so that the push edge sees a settled value
    apb_check(ADDR_QUEUE_LEVEL, level, {"QUEUE_LEVEL after ", what});
    expected_refusal <= '0;
    expect_error(bits, what);
  endtask

  // descriptors with one invalid field, nine decoder and four encoder variants
  function automatic dec_desc_words_t invalid_decoder_words(dec_desc_words_t words,
                                                            int unsigned variant);
    case (variant)
      0: words.desc0.row_code = CODE_RESERVED;
      1: words.desc0.col_code = CODE_RESERVED;
      2: words.desc0.p = 3'd2;
      3: {words.desc0.reduced_p, words.desc0.p} = {3'd3, 3'd6};
      4: {words.desc0.reduced_p, words.desc0.p} = {3'd2, 3'd4};
      5: {words.desc0.reduced_p, words.desc0.p} = {3'd4, 3'd3};
      6: words.desc0.max_half_iters = 4'd9;
      // a row-only descriptor ignores its stride, so it takes the return enable instead
      7: begin
        if (words.desc0.row_only) words.desc0.return_en = 1'b1;
        else words.desc1.stride = 8'd2;
      end
      default: {words.desc0.reduce_en, words.desc0.reduced_p} = {1'b0, 3'd6};
    endcase
    return words;
  endfunction

  function automatic enc_desc_words_t invalid_encoder_words(enc_desc_words_t words,
                                                            int unsigned variant);
    case (variant)
      0: words.desc0.row_code = CODE_RESERVED;
      1: words.desc0.col_code = CODE_RESERVED;
      2: words.desc1.stride = 8'd6;
      default: words.desc1.stride = 8'd0;
    endcase
    return words;
  endfunction
