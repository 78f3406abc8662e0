  // vectors
  logic [31:0] plan[PLAN_WORDS];
  llr_record_t llr_in[MAX_LLR];
  dec_desc_words_t dec_desc[MAX_BLOCKS];
  dec_block_record_t dec_block[MAX_BLOCKS];
  logic [31:0] dec_flags[MAX_BLOCKS];
  dec_out_record_t dec_out[MAX_OUT];
  engine_record_t engine_expect[MAX_ENGINE];
  refused_record_t refused_rows[MAX_REFUSED];
  rate_record_t rate_rows[MAX_RATE_GROUPS];
  enc_desc_words_t enc_desc[MAX_BLOCKS];
  enc_block_record_t enc_block[MAX_BLOCKS];
  enc_in_record_t enc_in[MAX_ENC];
  enc_out_record_t enc_out[MAX_ENC];
  logic [7:0] noise[MAX_NOISE];
  reset_record_t reset_table[MAX_RESETS];
  ret_block_record_t ret_block[MAX_BLOCKS];
  ret_out_record_t ret_out[MAX_RET];
  dec_hold_record_t dec_hold_table[MAX_BLOCKS];
  hint_block_record_t hint_table[MAX_BLOCKS];
  hint_pair_record_t hint_pairs[MAX_HINT_PAIRS];
  logic [ROW_MAP_W-1:0] dec_row_map[MAX_BLOCKS];
  logic [ROW_MAP_W-1:0] refused_map[MAX_REFUSED];

  string test_name;
  string vector_folder;
  string case_folder;

  int unsigned num_llr;
  int unsigned num_dec_blocks;
  int unsigned num_out;
  int unsigned num_engine;
  int unsigned num_enc_blocks;
  int unsigned num_enc_in;
  int unsigned num_enc_out;
  int unsigned num_refused;
  int unsigned num_rate_groups;
  int unsigned num_ret;
  int unsigned num_hint;
  int unsigned num_hint_pairs;
  logic loop_mode;

  // resets, each at the end of a section of the llr vectors
  int unsigned num_resets;
  int unsigned reset_markers[MAX_RESETS];

  // plan settings
  int unsigned watchdog_cycles;
  int unsigned max_errors;
  int unsigned power_blocks;
  // engine beats are compared unless the test turns that off
  int unsigned engine_check;
  logic [IRQ_W-1:0] irq_enable_setting;

  function automatic int unsigned out_start(int unsigned block);
    return int'(dec_block[block].out_start);
  endfunction

  function automatic int unsigned out_count(int unsigned block);
    return int'(dec_block[block].out_count);
  endfunction

  function automatic int unsigned engine_start(int unsigned block);
    return int'(dec_block[block].engine_start);
  endfunction

  function automatic int unsigned engine_count(int unsigned block);
    return int'(dec_block[block].engine_count);
  endfunction

  function automatic int unsigned engine_block(int unsigned entry);
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (entry < engine_start(b) + engine_count(b)) return b;
    end
    return num_dec_blocks;
  endfunction

  function automatic int unsigned enc_in_start(int unsigned block);
    return int'(enc_block[block].in_start);
  endfunction

  function automatic int unsigned enc_out_start(int unsigned block);
    return int'(enc_block[block].out_start);
  endfunction

  // 3D blocks send a twelfth status beat, the plane map
  function automatic logic third_block(int unsigned block);
    return block < num_dec_blocks && dec_desc[block].desc2.depth_code != 2'd0;
  endfunction

  function automatic int unsigned status_count(int unsigned block);
    return status_beat_count(third_block(block));
  endfunction

  // first status beat of a decoded block
  function automatic int unsigned status_start(int unsigned block);
    return out_start(block) + out_count(block) - status_count(block);
  endfunction

  // status fields of a decoded block and of single beats
  function automatic status_beat0_t status_beat0(int unsigned block);
    return status_beat0_t'(dec_out[status_start(block)].data);
  endfunction

  function automatic status_beat2_t status_beat2(int unsigned block);
    return status_beat2_t'(dec_out[status_start(block)+2].data);
  endfunction

  function automatic logic [BLOCK_ENABLE_W-1:0] enable_cycles(status_beat2_t beat);
    return beat.enable_cycles;
  endfunction

  function automatic logic [HINT_COUNT_W-1:0] header_records(hint_header_t header);
    return header.records;
  endfunction

  // return frame of a block, and the llr beats of the next round and its channel in the loop
  function automatic int unsigned ret_start(int unsigned block);
    if (block >= num_dec_blocks) return num_ret;
    return int'(ret_block[block].start);
  endfunction

  function automatic int unsigned ret_count(int unsigned block);
    return int'(ret_block[block].count);
  endfunction

  function automatic logic [31:0] ret_derived(int unsigned block);
    return ret_block[block].next_round;
  endfunction

  function automatic int unsigned ret_channel(int unsigned block);
    return int'(ret_block[block].channel);
  endfunction

  // decoded output holds: shortest hold, limit for the frame, and full ready outside the hold
  function automatic int unsigned dec_hold_min(int unsigned block);
    if (block >= num_dec_blocks) return 0;
    return int'(dec_hold_table[block].shortest);
  endfunction

  function automatic int unsigned dec_hold_limit(int unsigned block);
    return int'(dec_hold_table[block].limit);
  endfunction

  function automatic logic dec_steady(int unsigned block);
    return block < num_dec_blocks && dec_hold_table[block].steady;
  endfunction

  function automatic logic dec_held(int unsigned block);
    return dec_hold_min(block) != 0 && !dec_released[block];
  endfunction

  function automatic int unsigned next_frame_block(int unsigned block);
    for (int unsigned b = block; b < num_dec_blocks; b++) begin
      if (ret_count(b) != 0) return b;
    end
    return num_dec_blocks;
  endfunction

  // the llr source stops at the next round that is still to be formed
  function automatic int unsigned next_loop_gate(int unsigned block);
    for (int unsigned b = block; b < num_dec_blocks; b++) begin
      if (ret_derived(b) != NONE) return int'(ret_derived(b));
    end
    return num_llr;
  endfunction

  // hint list of a block: enable, the hint beats of its take and its flags
  function automatic logic hint_enabled(int unsigned block);
    return block < num_dec_blocks && dec_desc[block].desc0.hint_en;
  endfunction

  function automatic logic [31:0] hint_flags(int unsigned block);
    return block < num_dec_blocks ? hint_table[block].flags : '0;
  endfunction

  function automatic logic [31:0] hint_end(int unsigned block);
    return block < num_dec_blocks ? hint_table[block].take_end : NONE;
  endfunction

  // row-only blocks, and the blocks that the statistics count as failed
  function automatic logic row_only_block(int unsigned block);
    return block < num_dec_blocks && dec_desc[block].desc0.row_only;
  endfunction

  function automatic logic status_failed(status_beat0_t beat);
    return beat.row_only ? !beat.rows_valid : !beat.success;
  endfunction

  function automatic int unsigned dec_out_limit(int unsigned block);
    return block < num_dec_blocks ? out_start(block) : num_out;
  endfunction

  // stress.hex and enc_push.hex are optional, and a test without them runs at fixed rates
  task automatic read_stress();
    int file;
    for (int unsigned i = 0; i < STRESS_WORDS; i++) stress[i] = '0;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) enc_push_delay[b] = NONE;
    file = $fopen({case_folder, "/stress.hex"}, "r");
    if (file != 0) begin
      $fclose(file);
      for (int unsigned i = 0; i < STRESS_WORDS; i++) stress[i] = 'x;
      $readmemh({case_folder, "/stress.hex"}, stress);
      if ($isunknown(stress[STRESS_WORDS-1]))
        fail_now({"cannot read ", case_folder, "/stress.hex"});
      $readmemh({case_folder, "/enc_push.hex"}, enc_push_delay);
      if (num_enc_blocks != 0 && $isunknown(enc_push_delay[num_enc_blocks-1])) begin
        fail_now("encoder push delays incomplete");
      end
    end
    percent_period = stress[STRESS_PERIOD];
    full_pushes = stress[STRESS_FULL_PUSHES];
    read_period = stress[STRESS_READ_PERIOD];
    queue_checks = stress[STRESS_QUEUE_CHECKS][0];
  endtask

  // the llr marker that ends each section, one per reset
  task automatic find_reset_markers();
    int unsigned found;
    found = 0;
    for (int unsigned i = 0; i < num_llr; i++) begin
      if (llr_in[i].kind == KIND_RESET) begin
        if (found < MAX_RESETS) reset_markers[found] = i;
        found++;
      end
    end
    if (found != num_resets) begin
      fail_now($sformatf("%0d reset markers in the llr vectors for %0d resets", found, num_resets));
    end
  endtask

  // trigger of the next reset, and the blocks that may be pushed before it
  function automatic void pending_reset();
    if (reset_index < num_resets) begin
      reset_beat = reset_table[reset_index].beat;
      reset_stream = 32'(reset_table[reset_index].stream);
      reset_apb = reset_table[reset_index].apb;
      reset_drain = reset_table[reset_index].drain;
      dec_section_end = reset_table[reset_index].dec_first;
      enc_section_end = reset_table[reset_index].enc_first;
    end else begin
      reset_beat = NONE;
      reset_stream = STREAM_LLR;
      reset_apb = 1'b0;
      reset_drain = 1'b0;
      dec_section_end = num_dec_blocks;
      enc_section_end = num_enc_blocks;
    end
  endfunction

  function automatic string stream_name(int unsigned stream);
    case (stream)
      STREAM_LLR: return "llr input";
      STREAM_DEC_OUT: return "decoded output";
      STREAM_ENC_IN: return "encoder input";
      STREAM_RET: return "return output";
      STREAM_HINT: return "hint input";
      default: return "encoder output";
    endcase
  endfunction

  // a vector file that every test must have, even when it holds a single row of 0
  task automatic require_file(string name);
    int file;
    file = $fopen({case_folder, "/", name}, "r");
    if (file == 0) fail_now({"cannot read ", case_folder, "/", name});
    $fclose(file);
  endtask

  // resets and llr framing cases that the vectors hold
  task automatic show_events();
    int unsigned framing;
    string what;
    for (int unsigned r = 0; r < num_resets; r++) begin
      $display("%s: reset %0d after %s beat %0d, then decoder block %0d and encoder block %0d%s%s%s",
               test_name, r + 1, stream_name(32'(reset_table[r].stream)),
               reset_table[r].beat, reset_table[r].dec_first, reset_table[r].enc_first,
               reset_table[r].tail ? ", cut blocks offered on" : "",
               reset_table[r].apb ? ", during an apb access" : "",
               reset_table[r].drain ? ", once the outputs have drained" : "");
      $display("%s: reset %0d with the hint input at beat %0d", test_name, r + 1,
               reset_table[r].hint_limit);
    end
    framing = 0;
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (!status_beat0(b).framing_error) continue;
      if (dec_flags[b][FLAG_EARLY_TLAST]) what = "early tlast";
      else if (dec_flags[b][FLAG_CUT_BY_TUSER]) what = "start marker inside the block";
      else if (dec_flags[b][FLAG_LONG]) what = "tlast late or missing, surplus beats";
      else what = "tlast missing";
      $display("%s: framing error in decoder block %0d (tag %h), %s", test_name, b,
               dec_desc[b].desc1.tag, what);
      framing++;
    end
    $display("%s: %0d resets and %0d llr framing errors drawn", test_name, num_resets, framing);
    framing = 0;
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      logic [31:0] flags;
      flags = hint_flags(b);
      if (!flags[HINT_ENABLED]) continue;
      framing++;
      if (flags[HINT_MISMATCH]) what = "header of another tag";
      else if (flags[HINT_COUNT_HIGH]) what = "record count above 8";
      else if (flags[HINT_EARLY_TLAST]) what = "early tlast";
      else if (flags[HINT_MISSING_TLAST]) what = "tlast missing";
      else if (flags[HINT_CUT]) what = "cut by a header";
      else if (hint_end(b) == NONE) what = "lost before its list is taken";
      else continue;
      $display("%s: hint list of decoder block %0d (tag %h), %s", test_name, b, dec_desc[b].desc1.tag,
               what);
    end
    $display("%s: %0d decoder blocks with hints, %0d hint beats", test_name, framing, num_hint);
  endtask

  // vector files
  initial begin
    if (!$value$plusargs("case=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("vectors=%s", vector_folder)) vector_folder = "build/vectors/top";
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    if (!$value$plusargs("engine_check=%d", engine_check)) engine_check = 1;
    case_folder = {vector_folder, "/", test_name};
    for (int unsigned i = 0; i < PLAN_WORDS; i++) plan[i] = 'x;
    $readmemh({case_folder, "/plan.hex"}, plan);
    if ($isunknown(plan[PLAN_WORDS-1])) fail_now({"cannot read ", case_folder, "/plan.hex"});
    num_llr = plan[PLAN_NUM_LLR];
    num_dec_blocks = plan[PLAN_NUM_DEC_BLOCKS];
    num_out = plan[PLAN_NUM_OUT];
    num_engine = plan[PLAN_NUM_ENGINE];
    num_enc_blocks = plan[PLAN_NUM_ENC_BLOCKS];
    num_enc_in = plan[PLAN_NUM_ENC_IN];
    num_enc_out = plan[PLAN_NUM_ENC_OUT];
    loop_mode = plan[PLAN_LOOP][0];
    num_resets = plan[PLAN_NUM_RESETS];
    watchdog_cycles = plan[PLAN_WATCHDOG];
    llr_valid_percent = plan[PLAN_LLR_VALID];
    dec_ready_percent = plan[PLAN_DEC_READY];
    enc_valid_percent = plan[PLAN_ENC_VALID];
    enc_ready_percent = plan[PLAN_ENC_READY];
    irq_enable_setting = plan[PLAN_IRQ_ENABLE][IRQ_W-1:0];
    shadow_races = plan[PLAN_SHADOW_RACES];
    power_blocks = plan[PLAN_POWER_BLOCKS];
    enable_reads = plan[PLAN_ENABLE_READS];
    num_refused = plan[PLAN_REFUSED_PUSHES];
    num_rate_groups = plan[PLAN_RATE_GROUPS];
    num_ret = plan[PLAN_NUM_RET];
    ret_ready_percent = plan[PLAN_RET_READY];
    ret_hold_frame = plan[PLAN_RET_HOLD_FRAME];
    ret_hold_cycles = plan[PLAN_RET_HOLD_CYCLES];
    dec_holds = plan[PLAN_DEC_HOLDS];
    num_hint = plan[PLAN_NUM_HINT];
    hint_valid_percent = plan[PLAN_HINT_VALID];
    num_hint_pairs = plan[PLAN_HINT_PAIRS];
    if (num_llr > MAX_LLR || num_dec_blocks > MAX_BLOCKS || num_out > MAX_OUT ||
        num_engine > MAX_ENGINE || num_enc_blocks > MAX_BLOCKS || num_enc_in > MAX_ENC ||
        num_enc_out > MAX_ENC || plan[PLAN_NUM_NOISE] > MAX_NOISE || num_resets > MAX_RESETS ||
        num_refused > MAX_REFUSED || num_rate_groups > MAX_RATE_GROUPS || num_ret > MAX_RET ||
        num_hint > MAX_HINT || num_hint_pairs > MAX_HINT_PAIRS) begin
      fail_now("vectors exceed the testbench arrays");
    end
    if (num_dec_blocks == 0 && num_enc_blocks == 0) fail_now("vectors hold no block");
    $readmemh({case_folder, "/llr_in.hex"}, llr_in);
    $readmemh({case_folder, "/dec_desc.hex"}, dec_desc);
    $readmemh({case_folder, "/dec_block.hex"}, dec_block);
    $readmemh({case_folder, "/dec_flags.hex"}, dec_flags);
    $readmemh({case_folder, "/dec_out.hex"}, dec_out);
    $readmemh({case_folder, "/engine.hex"}, engine_expect);
    $readmemh({case_folder, "/enc_desc.hex"}, enc_desc);
    $readmemh({case_folder, "/enc_block.hex"}, enc_block);
    $readmemh({case_folder, "/enc_in.hex"}, enc_in);
    $readmemh({case_folder, "/enc_out.hex"}, enc_out);
    $readmemh({case_folder, "/noise.hex"}, noise);
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) ret_block[b] = 'x;
    $readmemh({case_folder, "/ret_block.hex"}, ret_block);
    $readmemh({case_folder, "/ret_out.hex"}, ret_out);
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) dec_hold_table[b] = 'x;
    $readmemh({case_folder, "/dec_hold.hex"}, dec_hold_table);
    for (int unsigned r = 0; r < MAX_RESETS; r++) reset_table[r] = 'x;
    $readmemh({case_folder, "/reset.hex"}, reset_table);
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) hint_table[b] = 'x;
    $readmemh({case_folder, "/hint_block.hex"}, hint_table);
    for (int unsigned p = 0; p < MAX_HINT_PAIRS; p++) hint_pairs[p] = 'x;
    $readmemh({case_folder, "/hint_pair.hex"}, hint_pairs);
    for (int unsigned r = 0; r < MAX_REFUSED; r++) refused_rows[r] = 'x;
    for (int unsigned r = 0; r < MAX_RATE_GROUPS; r++) rate_rows[r] = 'x;
    $readmemh({case_folder, "/refused.hex"}, refused_rows);
    $readmemh({case_folder, "/rate.hex"}, rate_rows);
    require_file("dec_row_map.hex");
    require_file("refused_map.hex");
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) dec_row_map[b] = 'x;
    for (int unsigned r = 0; r < MAX_REFUSED; r++) refused_map[r] = 'x;
    $readmemh({case_folder, "/dec_row_map.hex"}, dec_row_map);
    $readmemh({case_folder, "/refused_map.hex"}, refused_map);
    read_stress();
    if (num_dec_blocks != 0 && $isunknown(dec_block[num_dec_blocks-1])) begin
      fail_now("decoder block table incomplete");
    end
    if (num_dec_blocks != 0 && $isunknown(dec_flags[num_dec_blocks-1])) begin
      fail_now("decoder block flags incomplete");
    end
    if (num_enc_blocks != 0 && $isunknown(enc_block[num_enc_blocks-1])) begin
      fail_now("encoder block table incomplete");
    end
    if (num_out != 0 && $isunknown(dec_out[num_out-1]))
      fail_now("decoded output vectors incomplete");
    if (num_engine != 0 && $isunknown(engine_expect[num_engine-1]))
      fail_now("engine vectors incomplete");
    if (num_enc_out != 0 && $isunknown(enc_out[num_enc_out-1]))
      fail_now("encoder vectors incomplete");
    if (num_resets != 0 && $isunknown(reset_table[num_resets-1]))
      fail_now("reset table incomplete");
    if (num_refused != 0 && $isunknown(refused_rows[num_refused-1]))
      fail_now("refused push table incomplete");
    if (num_rate_groups != 0 && $isunknown(rate_rows[num_rate_groups-1]))
      fail_now("rate table incomplete");
    if (num_dec_blocks != 0 && $isunknown(ret_block[num_dec_blocks-1]))
      fail_now("return frame table incomplete");
    if (num_ret != 0 && $isunknown(ret_out[num_ret-1])) fail_now("return vectors incomplete");
    if (num_dec_blocks != 0 && $isunknown(dec_hold_table[num_dec_blocks-1]))
      fail_now("decoded output hold table incomplete");
    if (num_dec_blocks != 0 && $isunknown(hint_table[num_dec_blocks-1]))
      fail_now("hint block table incomplete");
    if (num_hint_pairs != 0 && $isunknown(hint_pairs[num_hint_pairs-1]))
      fail_now("hint timing pairs incomplete");
    if ($isunknown(dec_row_map[num_dec_blocks != 0 ? num_dec_blocks - 1 : 0]))
      fail_now("decoder row map table incomplete");
    if ($isunknown(refused_map[num_refused != 0 ? num_refused - 1 : 0]))
      fail_now("refused push row map table incomplete");
    llr_available = loop_mode ? 0 : num_llr;
    if (plan[PLAN_RET_LOOP][0]) llr_available = next_loop_gate(0);
    ret_frame_block = next_frame_block(0);
    llr_enabled   = !plan[PLAN_REGISTER_CHECKS][0] && num_refused == 0;
    enc_enabled   = !plan[PLAN_REGISTER_CHECKS][0] && num_refused == 0;
    $display("%s: %0d decoder blocks, %0d output beats, %0d engine beats, %0d encoder blocks, %0d return beats",
             test_name, num_dec_blocks, num_out, num_engine, num_enc_blocks, num_ret);
    find_reset_markers();
    pending_reset();
    show_events();
  end
