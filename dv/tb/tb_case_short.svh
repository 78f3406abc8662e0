  // pushes refused for their shortening or stride, each on empty queues
  task automatic short_refusals();
    for (int unsigned r = 0; r < num_refused; r++) begin
      logic [4:0] bits;
      string what;
      refused_record_t row;
      row  = refused_rows[r];
      bits = 5'(row.error);
      expected_refusal <= bits;
      if (row.kind == REFUSED_DECODER) begin
        what = $sformatf("refused decoder push %0d, DEC_DESC0 %h DEC_DESC1 %h", r, row.dec.desc0,
                         row.dec.desc1);
        refused_decoder_push(row.dec, refused_map[r], bits, '0, what);
      end else begin
        what = $sformatf("refused encoder push %0d, ENC_DESC0 %h ENC_DESC1 %h", r, row.enc.desc0,
                         row.enc.desc1);
        refused_encoder_push(row.enc, bits, '0, what);
      end
      if (row.reasons[REASON_SHORTENING]) shortening_refusals++;
      if (row.reasons[REASON_STRIDE]) stride_refusals++;
      if (row.reasons[REASON_ROW_ONLY]) row_rule_refusals++;
      if (row.kind == REFUSED_DECODER ? row.dec.desc2.depth_code != 2'd0 :
          row.enc.desc0.depth_code != 2'd0)
        depth_refusals++;
    end
    llr_enabled = 1'b1;
    enc_enabled = 1'b1;
  endtask

  // cycles per block of each rate group, beside the model's figures
  function automatic logic rate_table();
    logic measured;
    measured = 1'b1;
    $display("rate: code row x column, shortening in units of 8, p, user bits, cycles per block, MB/s at 425 MHz, schedule estimate, model enable count");
    for (int unsigned g = 0; g < num_rate_groups; g++) begin
      int unsigned first;
      int unsigned count;
      int unsigned cycles;
      int unsigned bits;
      dec_desc_words_t words;
      first = int'(rate_rows[g].first);
      count = int'(rate_rows[g].count);
      bits = int'(rate_rows[g].user_bits);
      words = dec_desc[first];
      if (out_block < first + count || count < 2) begin
        $display("rate: group %0d has only %0d of %0d blocks, no figure", g, out_block, first + count);
        measured = 1'b0;
        continue;
      end
      cycles = (first_beat_cycle[first+count-1] - first_beat_cycle[first]) / (count - 1);
      if (words.desc2.depth_code != 2'd0) begin
        code_e depth_code;
        depth_code = code_e'(words.desc2.depth_code - 2'd1);
        $display("rate: 3D n_r' x n_c' x n_d' %0d x %0d x %0d p %0d: %0d bits, %0d cycles, %0.1f MB/s, estimate %0d, enable %0d",
                 line_n(words.desc0.row_code, words.desc0.row_short),
                 line_n(words.desc0.col_code, words.desc0.col_short),
                 line_n(depth_code, words.desc2.depth_short), words.desc0.p, bits, cycles,
                 real'(bits) * 425.0 / (8.0 * real'(cycles)), rate_rows[g].estimate,
                 status_beat2(first).enable_cycles);

        // the schedule leaves no block faster than its estimate
        if (cycles < rate_rows[g].estimate) begin
          $display("error: rate group %0d takes %0d cycles per block, below its schedule estimate",
                   g, cycles);
          measured = 1'b0;
        end
        continue;
      end
      $display("rate: (%0d,%0d) x (%0d,%0d) short %0d x %0d p %0d: %0d bits, %0d cycles, %0.1f MB/s, estimate %0d, enable %0d",
               line_n(words.desc0.row_code, words.desc0.row_short),
               line_k(words.desc0.row_code, words.desc0.row_short),
               line_n(words.desc0.col_code, words.desc0.col_short),
               line_k(words.desc0.col_code, words.desc0.col_short), words.desc0.row_short,
               words.desc0.col_short, words.desc0.p, bits, cycles,
               real'(bits) * 425.0 / (8.0 * real'(cycles)), rate_rows[g].estimate,
               status_beat2(first).enable_cycles);
    end
    return measured;
  endfunction

  // end checks of the shortened codes
  task automatic short_end_checks(inout int unsigned errors, inout int unsigned checks);
    if (num_rate_groups != 0) begin
      checks++;
      if (!rate_table()) begin
        $display("error: a rate group was not measured or lies below its schedule estimate");
        errors++;
      end
    end
  endtask
