  // pushes refused for their shortening or stride, each on empty queues
  task automatic short_refusals();
    for (int unsigned r = 0; r < num_refused; r++) begin
      logic [4:0] bits;
      string what;
      bits = refused_rows[r][REFUSED_ERROR+:5];
      expected_refusal <= bits;
      if (refused_rows[r][REFUSED_KIND+:4] == 0) begin
        what = $sformatf("refused decoder push %0d, DEC_DESC0 %h DEC_DESC1 %h", r,
                         refused_rows[r][31:0], refused_rows[r][63:32]);
        refused_decoder_push(refused_rows[r][159:0], refused_map[r], bits, '0, what);
      end else begin
        what = $sformatf("refused encoder push %0d, ENC_DESC0 %h ENC_DESC1 %h", r,
                         refused_rows[r][191:160], refused_rows[r][223:192]);
        refused_encoder_push(refused_rows[r][223:160], bits, '0, what);
      end
      if (refused_rows[r][REFUSED_REASON+REASON_SHORTENING]) shortening_refusals++;
      if (refused_rows[r][REFUSED_REASON+REASON_STRIDE]) stride_refusals++;
      if (refused_rows[r][REFUSED_REASON+REASON_ROW_ONLY]) row_rule_refusals++;
      if (refused_rows[r][REFUSED_KIND+:4] == 0 ? refused_rows[r][DESC_DEPTH_CODE+:2] != 2'd0 :
          refused_rows[r][160+ENC_DESC_DEPTH_CODE+:2] != 2'd0)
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
      logic [159:0] words;
      first = int'(rate_rows[g][15:0]);
      count = int'(rate_rows[g][31:16]);
      bits = int'(rate_rows[g][63:32]);
      words = dec_desc[first];
      if (out_block < first + count || count < 2) begin
        $display("rate: group %0d has only %0d of %0d blocks, no figure", g, out_block, first + count);
        measured = 1'b0;
        continue;
      end
      cycles = (first_beat_cycle[first+count-1] - first_beat_cycle[first]) / (count - 1);
      if (words[DESC_DEPTH_CODE+:2] != 2'd0) begin
        code_e depth_code;
        depth_code = code_e'(words[DESC_DEPTH_CODE+:2] - 2'd1);
        $display("rate: 3D n_r' x n_c' x n_d' %0d x %0d x %0d p %0d: %0d bits, %0d cycles, %0.1f MB/s, estimate %0d, enable %0d",
                 line_n(code_e'(words[1:0]), short_t'(words[24:20])),
                 line_n(code_e'(words[3:2]), short_t'(words[29:25])),
                 line_n(depth_code, short_t'(words[DESC_DEPTH_SHORT+:SHORT_W])), words[10:8], bits, cycles,
                 real'(bits) * 425.0 / (8.0 * real'(cycles)), rate_rows[g][95:64],
                 dec_out[status_start(first)+2][31:0]);

        // the schedule leaves no block faster than its estimate
        if (cycles < rate_rows[g][95:64]) begin
          $display("error: rate group %0d takes %0d cycles per block, below its schedule estimate",
                   g, cycles);
          measured = 1'b0;
        end
        continue;
      end
      $display("rate: (%0d,%0d) x (%0d,%0d) short %0d x %0d p %0d: %0d bits, %0d cycles, %0.1f MB/s, estimate %0d, enable %0d",
               line_n(code_e'(words[1:0]), short_t'(words[24:20])),
               line_k(code_e'(words[1:0]), short_t'(words[24:20])),
               line_n(code_e'(words[3:2]), short_t'(words[29:25])),
               line_k(code_e'(words[3:2]), short_t'(words[29:25])), words[24:20], words[29:25],
               words[10:8], bits, cycles, real'(bits) * 425.0 / (8.0 * real'(cycles)),
               rate_rows[g][95:64], dec_out[status_start(first)+2][31:0]);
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
