  // scoreboard state, every variable set at time zero
  int unsigned cycle;
  int unsigned apb_errors;
  int unsigned apb_checks;
  int unsigned out_errors;
  int unsigned out_checks;
  int unsigned engine_errors;
  int unsigned engine_checks;
  int unsigned enc_errors;
  int unsigned enc_checks;
  int unsigned irq_errors;
  int unsigned irq_checks;
  int unsigned assert_errors;
  logic reset_request;
  logic reset_late;
  logic reset_taken;
  int unsigned resets_done;
  int unsigned resets_handled;
  logic apb_aborted;
  int unsigned release_edges;
  logic ports_closed;

  // the pending reset, and the first blocks and beats after the last one taken
  int unsigned reset_index;
  int unsigned reset_stream;
  int unsigned reset_beat;
  logic reset_apb;
  logic reset_tail;
  logic reset_drain;
  int unsigned dec_section_end;
  int unsigned enc_section_end;
  int unsigned first_after_reset;
  int unsigned enc_first_after_reset;
  int unsigned enc_post_in;
  int unsigned enc_post_out;

  int unsigned llr_pointer;
  int unsigned llr_available;
  logic llr_drop_tail;
  logic llr_reset_seen;
  logic llr_marker_held;
  int unsigned llr_hold_cycles;
  logic dec_late_take;
  logic llr_enabled;
  int unsigned reset_marker;
  int unsigned llr_valid_percent;
  int unsigned dec_ready_percent;
  int unsigned enc_valid_percent;
  int unsigned enc_ready_percent;
  int unsigned hint_valid_percent;

  int unsigned out_pointer;
  int unsigned out_block;
  int unsigned dec_blocks_done;
  logic dec_jumped;
  int unsigned first_beat_cycle[MAX_BLOCKS];
  int unsigned engine_pointer;
  logic engine_jumped;

  int unsigned enc_in_pointer;
  int unsigned enc_out_pointer;
  int unsigned enc_blocks_done;
  logic enc_drop_tail;
  logic enc_reset_seen;
  logic enc_enabled;
  logic enc_jumped;
  int unsigned noise_pointer;

  int unsigned dec_pushed;
  int unsigned enc_pushed;
  int unsigned status_checked;
  logic finished;

  // hint source state, and the records still to come of the last header taken
  int unsigned hint_pointer;
  int unsigned hint_limit;
  logic [5:0] hint_marks;
  logic hint_holding;
  int unsigned hint_hold_length;
  int unsigned hint_records_left;
  int unsigned hint_errors;

  // stream positions at the reset, for the cover points
  logic llr_in_block;
  logic dec_out_in_block;
  logic enc_in_in_block;
  logic enc_out_in_block;
  logic ret_in_block;
  logic [5:0] reset_mid;
  logic reset_row_mid;
  logic reset_third_mid;
  logic reset_sampled;

  // interrupt and error expectations
  logic [IRQ_W-1:0] irq_status_model;
  logic [IRQ_W-1:0] irq_enable_model;
  logic [4:0] error_model;
  logic [4:0] expected_refusal;
  logic irq_expected;
  logic irq_cleared;

  // last status shadow races
  int unsigned shadow_races;
  int unsigned races_done;
  logic race_armed;
  logic race_release;
  int unsigned races_reached;
  int unsigned races_reached_seen;
  logic [7:0] counter_moved;

  // pushes refused on purpose
  int unsigned dec_full_refusals;
  int unsigned enc_full_refusals;
  int unsigned invalid_refusals;
  int unsigned refusals_seen[7];
  int unsigned shortening_refusals;
  int unsigned stride_refusals;
  int unsigned row_rule_refusals;
  int unsigned depth_refusals;

  // enable counts of the power test, taken from the status beats
  longint unsigned power_enable_rtl;
  longint unsigned baseline_enable_rtl;

  logic block_done_pulse;
  logic [31:0] block_done_flags;
  logic [31:0] block_done_hints;

  int unsigned stream_errors[6];

  // encoder framing cases seen and checked
  int unsigned framing_seen;
  int unsigned framing_checked;
  int unsigned framing_settle;
  logic [15:0] framing_tag_seen[MAX_BLOCKS];

  // stress settings and the queue levels that the testbench follows
  logic [31:0] stress[STRESS_WORDS];
  enc_push_record_t enc_push_delay[MAX_BLOCKS];
  int unsigned percent_period;
  int unsigned full_pushes;
  int unsigned full_pushes_done;
  int unsigned section_rounds;
  int unsigned read_period;
  int unsigned next_random_read;
  int unsigned random_reads_done;
  logic queue_checks;
  logic source_hold;
  int unsigned dec_queue_model;
  int unsigned enc_queue_model;
  int unsigned enc_stall_cycles;
  int unsigned delayed_pushes;
  int unsigned queue_errors;

  // Registers take a sent block one edge after its last beat, and
  // QUEUE_LEVEL takes a push two edges after its transfer.
  int unsigned dec_done_register;
  int unsigned enc_done_register;
  int unsigned dec_level_register;
  int unsigned enc_level_register;
  logic [IRQ_W-2:0] block_done_previous;
  logic framing_previous;
  logic dec_push_queued;
  logic enc_push_queued;

  // register view in the cycle in which the last APB access completed
  int unsigned read_dec_done;
  int unsigned read_enc_done;
  int unsigned read_dec_level;
  int unsigned read_enc_level;
  logic [IRQ_W-1:0] read_irq_status;
  logic [4:0] read_error;
  int unsigned read_ret_done;

  // return output
  int unsigned ret_pointer;
  int unsigned ret_frame_block;
  int unsigned ret_frames_done;
  int unsigned ret_done_register;
  int unsigned ret_checked;
  int unsigned ret_errors;
  int unsigned ret_checks;
  int unsigned ret_ready_percent;
  logic ret_jumped;
  logic ret_done_pulse;
  int unsigned ret_last_cycle;
  int unsigned loop_errors;
  int unsigned loop_beats;

  // a return output held back by the host
  int unsigned ret_hold_frame;
  int unsigned ret_hold_cycles;
  int unsigned ret_hold_left;
  int unsigned ret_hold_block;
  int unsigned llr_stall_run;
  logic ret_hold_active;
  logic ret_hold_done;

  // decoded outputs held back by the host until their frames are sent
  int unsigned dec_holds;
  int unsigned dec_holds_done;
  int unsigned dec_hold_offered;
  int unsigned dec_hold_frame_at;
  logic dec_released[MAX_BLOCKS];

  // enable counter pairs read while blocks decode
  int unsigned enable_reads;
  int unsigned enable_reads_done;
  int unsigned llr_blocks_started;
  int unsigned last_engine_cycle;
  int unsigned next_enable_read;
  longint unsigned enable_previous;

  initial begin
    cycle = 0;
    apb_errors = 0;
    apb_checks = 0;
    out_errors = 0;
    out_checks = 0;
    engine_errors = 0;
    engine_checks = 0;
    enc_errors = 0;
    enc_checks = 0;
    irq_errors = 0;
    irq_checks = 0;
    assert_errors = 0;
    reset_request = 1'b0;
    reset_late = 1'b0;
    reset_taken = 1'b0;
    resets_done = 0;
    resets_handled = 0;
    reset_index = 0;
    first_after_reset = 0;
    enc_first_after_reset = 0;
    enc_post_in = 0;
    enc_post_out = 0;
    apb_aborted = 1'b0;
    release_edges = 0;
    llr_pointer = 0;
    llr_available = 0;
    llr_drop_tail = 1'b0;
    llr_reset_seen = 1'b0;
    llr_marker_held = 1'b0;
    llr_hold_cycles = 0;
    llr_enabled = 1'b0;
    reset_marker = 0;
    out_pointer = 0;
    out_block = 0;
    dec_blocks_done = 0;
    dec_jumped = 1'b0;
    engine_pointer = 0;
    engine_jumped = 1'b0;
    enc_in_pointer = 0;
    enc_out_pointer = 0;
    enc_blocks_done = 0;
    enc_drop_tail = 1'b0;
    enc_reset_seen = 1'b0;
    enc_enabled = 1'b0;
    enc_jumped = 1'b0;
    noise_pointer = 0;
    dec_pushed = 0;
    enc_pushed = 0;
    status_checked = 0;
    finished = 1'b0;
    llr_in_block = 1'b0;
    dec_out_in_block = 1'b0;
    enc_in_in_block = 1'b0;
    enc_out_in_block = 1'b0;
    reset_mid = '0;
    reset_row_mid = 1'b0;
    reset_third_mid = 1'b0;
    reset_sampled = 1'b0;
    irq_status_model = '0;
    irq_enable_model = '0;
    error_model = '0;
    expected_refusal = '0;
    irq_cleared = 1'b0;
    races_done = 0;
    race_armed = 1'b0;
    race_release = 1'b0;
    races_reached = 0;
    races_reached_seen = 0;
    counter_moved = '0;
    dec_full_refusals = 0;
    enc_full_refusals = 0;
    invalid_refusals = 0;
    for (int unsigned i = 0; i < 7; i++) refusals_seen[i] = 0;
    shortening_refusals = 0;
    stride_refusals = 0;
    row_rule_refusals = 0;
    depth_refusals = 0;
    power_enable_rtl = 0;
    baseline_enable_rtl = 0;
    block_done_pulse = 1'b0;
    block_done_flags = '0;
    block_done_hints = '0;
    framing_seen = 0;
    framing_checked = 0;
    framing_settle = 0;
    enable_reads_done = 0;
    llr_blocks_started = 0;
    last_engine_cycle = 0;
    next_enable_read = 0;
    enable_previous = 0;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) first_beat_cycle[b] = 0;
    full_pushes_done = 0;
    section_rounds = 0;
    next_random_read = 0;
    random_reads_done = 0;
    source_hold = 1'b0;
    dec_queue_model = 0;
    enc_queue_model = 0;
    enc_stall_cycles = 0;
    delayed_pushes = 0;
    queue_errors = 0;
    read_dec_done = 0;
    read_enc_done = 0;
    read_dec_level = 0;
    read_enc_level = 0;
    read_irq_status = '0;
    read_error = '0;
    dec_done_register = 0;
    enc_done_register = 0;
    dec_level_register = 0;
    enc_level_register = 0;
    block_done_previous = '0;
    framing_previous = 1'b0;
    dec_push_queued = 1'b0;
    enc_push_queued = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    s_llr_tvalid = 1'b0;
    m_dec_tready = 1'b0;
    s_enc_tvalid = 1'b0;
    m_enc_tready = 1'b0;
    m_ret_tready = 1'b0;
    ret_in_block = 1'b0;
    read_ret_done = 0;
    ret_pointer = 0;
    ret_frames_done = 0;
    ret_done_register = 0;
    ret_checked = 0;
    ret_errors = 0;
    ret_checks = 0;
    ret_jumped = 1'b0;
    ret_done_pulse = 1'b0;
    ret_last_cycle = 0;
    loop_errors = 0;
    loop_beats = 0;
    ret_hold_left = 0;
    ret_hold_block = 0;
    llr_stall_run = 0;
    ret_hold_active = 1'b0;
    ret_hold_done = 1'b0;
    dec_holds_done = 0;
    dec_hold_offered = 0;
    dec_hold_frame_at = NONE;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) dec_released[b] = 1'b0;
  end
