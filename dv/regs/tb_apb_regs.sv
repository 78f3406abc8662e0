module tb_apb_regs;

  localparam int unsigned WATCHDOG_CYCLES = 600000;

  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CONFIG = 12'h004;
  localparam logic [11:0] DEC_DESC0 = 12'h010;
  localparam logic [11:0] DEC_DESC1 = 12'h014;
  localparam logic [11:0] DEC_DESC2 = 12'h018;
  localparam logic [11:0] DEC_DESC3 = 12'h01C;
  localparam logic [11:0] DEC_DESC4 = 12'h020;
  localparam logic [11:0] DEC_PUSH = 12'h024;
  localparam logic [11:0] ENC_DESC0 = 12'h030;
  localparam logic [11:0] ENC_DESC1 = 12'h034;
  localparam logic [11:0] ENC_PUSH = 12'h038;
  localparam logic [11:0] QUEUE_LEVEL = 12'h040;
  localparam logic [11:0] ERROR = 12'h044;
  localparam logic [11:0] ENC_FRAMING_TAG = 12'h048;
  localparam logic [11:0] IRQ_STATUS = 12'h050;
  localparam logic [11:0] IRQ_ENABLE = 12'h054;
  localparam logic [11:0] STAT_DEC_BLOCKS = 12'h060;
  localparam logic [11:0] STAT_DEC_FAILED = 12'h064;
  localparam logic [11:0] STAT_ENC_BLOCKS = 12'h068;
  localparam logic [11:0] STAT_HALF_ITERS = 12'h06C;
  localparam logic [11:0] STAT_CORRECTED = 12'h070;
  localparam logic [11:0] STAT_DEC_FRAMING = 12'h074;
  localparam logic [11:0] STAT_ENABLE_LO = 12'h078;
  localparam logic [11:0] STAT_ENABLE_HI = 12'h07C;
  localparam logic [11:0] STAT_RETURNED = 12'h080;
  localparam logic [11:0] STAT_HINTED = 12'h084;
  localparam logic [11:0] DEC_ROW_MAP0 = 12'h0C0;
  localparam logic [11:0] LAST_STATUS0 = 12'h100;

  localparam logic [31:0] ERR_DEC_FULL = 32'h01;
  localparam logic [31:0] ERR_DEC_INVALID = 32'h02;
  localparam logic [31:0] ERR_ENC_FULL = 32'h04;
  localparam logic [31:0] ERR_ENC_INVALID = 32'h08;
  localparam logic [31:0] ERR_ENC_FRAMING = 32'h10;
  localparam logic [31:0] IRQ_DEC_DONE = 32'h1;
  localparam logic [31:0] IRQ_DEC_FAIL = 32'h2;
  localparam logic [31:0] IRQ_ENC_DONE = 32'h4;
  localparam logic [31:0] IRQ_ERROR = 32'h8;

  // a valid decoder descriptor: codes 2 and 1, 6 half-iterations, p 4, reduced p 3
  localparam logic [31:0] DEC0_VALID = 32'h0007_3461;
  localparam logic [31:0] DEC0_LAYOUT_MASK = 32'h3ff0_000f;
  localparam logic [31:0] DEC2_STAGED = 32'h370a_b2f1;
  localparam logic [31:0] DEC3_STAGED = 32'hffdb_9753;
  localparam logic [31:0] DEC4_STAGED = 32'h4433_2211;

  // row-only variant: codes 2 and 1 (128 rows), one half-iteration, p 4, reduced p 3
  localparam logic [31:0] DEC0_ROW_ONLY = 32'h8003_3416;

  logic clk;
  logic rst_n;
  logic ready;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic dec_push;
  vx_pkg::dec_desc_t dec_push_desc;
  logic dec_full;
  logic [2:0] dec_level;
  logic dec_valid;
  vx_pkg::dec_desc_t dec_head;
  logic dec_pop;
  logic enc_push;
  vx_pkg::enc_desc_t enc_push_desc;
  logic enc_full;
  logic [2:0] enc_level;
  logic enc_valid;
  vx_pkg::enc_desc_t enc_head;
  logic enc_pop;
  logic status_sent;
  vx_pkg::status_t sent_status;
  logic return_done;
  logic enc_block_sent;
  logic enc_framing_error;
  vx_pkg::tag_t enc_framing_tag;
  logic [63:0] enable_count;
  logic [63:0] enable_value;
  logic [63:0] enable_counter;
  logic [63:0] enable_start;
  logic [6:0] enable_step;
  logic enable_running;

  // the enable counter either holds a set value or counts by up to 64 a cycle
  assign enable_count = enable_running ? enable_counter : enable_value;

  always @(negedge clk) enable_step <= 7'($urandom_range(0, 64));

  vx_apb_regs dut (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .dec_push(dec_push),
      .dec_push_desc(dec_push_desc),
      .dec_full(dec_full),
      .dec_level(dec_level),
      .enc_push(enc_push),
      .enc_push_desc(enc_push_desc),
      .enc_full(enc_full),
      .enc_level(enc_level),
      .status_sent(status_sent),
      .sent_status(sent_status),
      .return_done(return_done),
      .enc_block_sent(enc_block_sent),
      .enc_framing_error(enc_framing_error),
      .enc_framing_tag(enc_framing_tag),
      .enable_count(enable_count)
  );

  vx_job_queue #(
      .T(vx_pkg::dec_desc_t)
  ) dec_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(dec_push),
      .push_data(dec_push_desc),
      .full(dec_full),
      .level(dec_level),
      .valid(dec_valid),
      .head(dec_head),
      .pop(dec_pop)
  );

  vx_job_queue #(
      .T(vx_pkg::enc_desc_t)
  ) enc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(enc_push),
      .push_data(enc_push_desc),
      .full(enc_full),
      .level(enc_level),
      .valid(enc_valid),
      .head(enc_head),
      .pop(enc_pop)
  );

  string test_name;
  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ready follows reset through two flops, as at the top level
  logic [1:0] ready_pipe;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_pipe <= '0;
    else ready_pipe <= {ready_pipe[0], 1'b1};
  end
  assign ready = ready_pipe[1];

  // events placed in the access cycle of the next transfer
  logic pop_dec_in_access;
  logic pop_enc_in_access;
  logic sent_in_access;
  logic framing_in_access;
  logic enc_sent_in_access;
  logic returned_in_setup;
  logic returned_pulse;
  logic access_cycle;
  logic status_pulse;
  logic enc_sent_pulse;
  logic framing_pulse;

  assign access_cycle = psel && penable && pready;
  logic drain;

  assign dec_pop = (pop_dec_in_access && access_cycle) || (drain && dec_valid);
  assign enc_pop = (pop_enc_in_access && access_cycle) || (drain && enc_valid);
  assign status_sent = status_pulse || (sent_in_access && access_cycle);
  assign enc_block_sent = enc_sent_pulse || (enc_sent_in_access && access_cycle);
  assign enc_framing_error = framing_pulse || (framing_in_access && access_cycle);
  assign return_done = returned_pulse || (returned_in_setup && psel && !penable);

  // queue levels by cycle, for the edge at which a push lands
  logic [2:0] dec_level_log[16];
  logic [2:0] enc_level_log[16];

  always @(posedge clk) begin
    dec_level_log[cycle%16] <= dec_level;
    enc_level_log[cycle%16] <= enc_level;
  end

  // transfer monitor
  logic done_seen;
  logic [31:0] done_rdata;
  logic [63:0] done_enable;
  logic done_error;
  int unsigned done_cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    done_seen <= access_cycle;
    if (enable_running) enable_counter <= enable_counter + 64'(enable_step);
    else enable_counter <= enable_start;
    if (access_cycle) begin
      done_enable <= enable_count;
      done_rdata  <= prdata;
      done_error  <= pslverr;
      done_cycle  <= cycle;
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s watchdog", test_name);
      $fatal(1);
    end
  end

  // descriptors as they leave for the queues
  int unsigned dec_pushes;
  int unsigned enc_pushes;
  vx_pkg::dec_desc_t dec_pushed;
  vx_pkg::enc_desc_t enc_pushed;
  always @(posedge clk) begin
    if (dec_push) begin
      dec_pushes <= dec_pushes + 1;
      dec_pushed <= dec_push_desc;
    end
    if (enc_push) begin
      enc_pushes <= enc_pushes + 1;
      enc_pushed <= enc_push_desc;
    end
  end

  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] data,
                          output logic [31:0] read_data, output logic error);
    @(negedge clk);
    transfer_now(write, address, data, read_data, error);
  endtask

  // setup phase in the current cycle, so it may follow the previous access
  task automatic transfer_now(input logic write, input logic [11:0] address,
                              input logic [31:0] data, output logic [31:0] read_data,
                              output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (!done_seen);
    psel = 1'b0;
    penable = 1'b0;
    read_data = done_rdata;
    error = done_error;
  endtask

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $display("TEST FAILED %s %s: got %h, expected %h", test_name, what, got, expected);
    end
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    transfer(1'b1, address, data, unused, error);
    check($sformatf("pslverr of write to %h", address), 32'(error), 32'(0));
  endtask

  // a write whose setup phase is the cycle after the previous access
  task automatic write_next(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    transfer_now(1'b1, address, data, unused, error);
    check($sformatf("pslverr of write to %h", address), 32'(error), 32'(0));
  endtask

  // A push in access cycle n leaves the level unchanged after edge n, apart
  // from a pop in that cycle, and is counted after edge n + 1.
  task automatic check_push_edge(input string what, input logic encoder, input int unsigned access,
                                 input logic [2:0] after_access, input logic [2:0] after_next);
    logic [2:0] level_access_edge;
    logic [2:0] level_next_edge;
    while (cycle < access + 3) @(negedge clk);
    level_access_edge = encoder ? enc_level_log[(access+1)%16] : dec_level_log[(access+1)%16];
    level_next_edge   = encoder ? enc_level_log[(access+2)%16] : dec_level_log[(access+2)%16];
    check($sformatf("%s, level after the access edge", what), 32'(level_access_edge),
          32'(after_access));
    check($sformatf("%s, level one edge later", what), 32'(level_next_edge), 32'(after_next));
  endtask

  task automatic read_check(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] data;
    logic error;
    transfer(1'b0, address, 32'h0, data, error);
    check($sformatf("pslverr of read of %h", address), 32'(error), 32'(0));
    check($sformatf("read of %h", address), data, expected);
  endtask

  task automatic read_value(input logic [11:0] address, output logic [31:0] data);
    logic error;
    transfer(1'b0, address, 32'h0, data, error);
  endtask

  // sent_status is held for a cycle before status_sent, as the output unit does
  task automatic pulse_status(input vx_pkg::status_t status);
    @(negedge clk);
    sent_status = status;
    @(negedge clk);
    status_pulse = 1'b1;
    @(negedge clk);
    status_pulse = 1'b0;
  endtask

  function automatic logic [31:0] record_word(vx_pkg::status_t s, int unsigned index);
    logic [63:0] beat;
    int unsigned b;
    b = index / 2;
    beat = '0;
    case (b)
      0:
      beat = {
        15'd0,
        s.corrected_bits,
        3'd0,
        s.depth,
        s.rows_valid,
        s.row_only,
        s.hint_mismatch,
        s.hint_framing,
        s.return_frame,
        s.framing_error,
        s.erasure_overload,
        s.success,
        s.half_iters,
        s.tag
      };
      1: beat = {4'd0, s.fail_col_count, 4'd0, s.fail_row_count, s.fail_depth_count, 3'd0, s.erasure_count};
      2: beat = {15'd0, s.hinted_count, s.enable_cycles};
      3, 4, 5, 6: beat = s.fail_row_map[64*(b-3)+:64];
      7, 8, 9, 10: beat = s.fail_col_map[64*(b-7)+:64];
      default: beat = s.fail_plane_map;
    endcase
    return (index % 2 == 1) ? beat[63:32] : beat[31:0];
  endfunction

  function automatic vx_pkg::status_t random_status();
    vx_pkg::status_t s;
    s.tag = 16'($urandom);
    s.half_iters = 4'($urandom_range(8));
    s.row_only = 1'($urandom);
    s.rows_valid = s.row_only && 1'($urandom);
    s.success = !s.row_only && 1'($urandom);
    s.erasure_overload = 1'($urandom);
    s.framing_error = 1'($urandom);
    s.return_frame = 1'($urandom);
    s.corrected_bits = 17'($urandom);
    s.erasure_count = 17'($urandom);
    s.depth = !s.row_only && 1'($urandom);
    s.fail_row_count = s.depth ? 12'($urandom) : 12'($urandom_range(256));
    s.fail_col_count = s.depth ? 12'($urandom) : 12'($urandom_range(256));
    s.fail_depth_count = s.depth ? 12'($urandom) : '0;
    s.fail_plane_map = s.depth ? {$urandom, $urandom} : '0;
    s.enable_cycles = $urandom;
    s.hint_framing = 1'($urandom);
    s.hint_mismatch = 1'($urandom);
    s.hinted_count = 17'($urandom);
    for (int unsigned i = 0; i < 8; i++) begin
      s.fail_row_map[32*i+:32] = $urandom;
      s.fail_col_map[32*i+:32] = $urandom;
    end
    return s;
  endfunction

  // STAT_DEC_FAILED and DEC_FAIL take a row-only block by its rows-valid flag
  function automatic logic block_failed(vx_pkg::status_t s);
    return s.row_only ? !s.rows_valid : !s.success;
  endfunction

  // the testbench's copy of DEC_ROW_MAP0..7
  logic [vx_pkg::MAX_N-1:0] staged_row_map;

  task automatic write_row_map(input logic [vx_pkg::MAX_N-1:0] map);
    for (int unsigned w = 0; w < vx_pkg::MAX_N / 32; w++) begin
      write_reg(DEC_ROW_MAP0 + 12'(4 * w), map[32*w+:32]);
    end
    staged_row_map = map;
  endtask

  // a map of at least one row, listing rows from first to last - 1 only
  function automatic logic [vx_pkg::MAX_N-1:0] random_rows(int unsigned first, int unsigned last);
    logic [vx_pkg::MAX_N-1:0] map;
    int unsigned spacing;
    map = '0;
    spacing = $urandom_range(1, 8);
    for (int unsigned r = first; r < last; r++) map[r] = $urandom_range(1, spacing) == 1;
    map[$urandom_range(first, last-1)] = 1'b1;
    return map;
  endfunction

  task automatic dec_push_expect(input logic [31:0] desc0, input logic [31:0] desc1,
                                 input logic [31:0] expected_error, input string what);
    logic [31:0] level_before;
    int unsigned push_cycle;
    read_value(QUEUE_LEVEL, level_before);
    write_reg(DEC_DESC0, desc0);
    write_reg(DEC_DESC1, desc1);
    write_reg(DEC_PUSH, 32'h0);
    push_cycle = done_cycle;
    check_push_edge($sformatf("decoder push, %s", what), 1'b0, push_cycle, 3'(level_before),
                    3'(level_before) + 3'(expected_error == 0));
    read_check(ERROR, expected_error);
    read_check(QUEUE_LEVEL, (expected_error == 0) ? level_before + 1 : level_before);
    if (expected_error != 0) begin
      write_reg(ERROR, expected_error);
      read_check(ERROR, 32'h0);
    end
    $display("checked decoder push: %s", what);
  endtask

  // refusal rules and queued fields of the specification
  function automatic int unsigned code_length(logic [1:0] code);
    case (code)
      2'd0: return 64;
      2'd1: return 128;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned common_divisor(int unsigned a, int unsigned b);
    int unsigned rest;
    while (b != 0) begin
      rest = a % b;
      a = b;
      b = rest;
    end
    return a;
  endfunction

  function automatic int unsigned block_rows(logic [31:0] desc0);
    return code_length(desc0[3:2]) - 8 * int'(desc0[29:25]);
  endfunction

  function automatic logic shape_refused(logic [31:0] desc0);
    if (desc0[1:0] == 2'd3 || desc0[3:2] == 2'd3) return 1'b1;
    if (desc0[24:20] > code_length(desc0[1:0]) / 16) return 1'b1;
    return desc0[29:25] > code_length(desc0[3:2]) / 16;
  endfunction

  function automatic logic layout_refused(logic [31:0] desc0, logic [31:0] desc1);
    if (shape_refused(desc0)) return 1'b1;
    return common_divisor(desc1[7:0], block_rows(desc0)) != 1;
  endfunction

  // A row-only block has no interleave, takes one row half-iteration at
  // most and no return, and lists at least one of its n_c' rows.
  function automatic logic row_only_refused(logic [31:0] desc0, logic [vx_pkg::MAX_N-1:0] map);
    if (desc0[19] || desc0[7:4] > 1 || map == '0) return 1'b1;
    for (int unsigned r = block_rows(desc0); r < vx_pkg::MAX_N; r++) begin
      if (map[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the testbench's copy of the depth fields of DEC_DESC2
  logic [31:0] staged_dec2 = DEC2_STAGED;

  function automatic logic dec_refused(logic [31:0] desc0, logic [31:0] desc1);
    if (desc0[10:8] < 3 || desc0[10:8] > 5) return 1'b1;
    if (desc0[14:12] < 3 || desc0[14:12] > desc0[10:8]) return 1'b1;
    if (desc0[7:4] > 8) return 1'b1;
    if (desc0[31] && staged_dec2[31:30] != 2'd0) return 1'b1;
    if (!desc0[31]) return layout_refused(desc0, desc1) || depth_refused(
        desc0, desc1, staged_dec2[31:30], staged_dec2[14:10]
    );
    if (shape_refused(desc0)) return 1'b1;
    return row_only_refused(desc0, staged_row_map);
  endfunction

  function automatic vx_pkg::dec_desc_t dec_expected(logic [31:0] desc0, logic [31:0] desc1);
    vx_pkg::dec_desc_t desc;
    desc.row_code = vx_pkg::code_e'(desc0[1:0]);
    desc.col_code = vx_pkg::code_e'(desc0[3:2]);
    desc.max_half_iters = desc0[7:4];
    desc.p = desc0[10:8];
    desc.reduced_p = desc0[14:12];
    desc.early_term_en = desc0[16];
    desc.skip_en = desc0[17];
    desc.reduce_en = desc0[18];
    desc.return_en = desc0[19];
    desc.row_short = desc0[24:20];
    desc.col_short = desc0[29:25];
    desc.hint_en = desc0[30];
    desc.row_only = desc0[31];
    desc.row_map = staged_row_map;
    desc.stride = 8'(desc1[7:0] % block_rows(desc0));
    desc.offset = 8'(desc1[15:8] % block_rows(desc0));
    desc.tag = desc1[31:16];
    desc.reduce_threshold = DEC2_STAGED[9:0];
    desc.skip_threshold = DEC2_STAGED[20:16];
    desc.tracks_minus_one = DEC2_STAGED[28:24];
    desc.alpha_table = DEC3_STAGED;
    desc.beta_table = DEC4_STAGED;
    desc.depth_en = 1'b0;
    desc.depth_code = vx_pkg::code_e'(2'd3);
    desc.depth_short = DEC2_STAGED[14:10];
    desc.stride_planes = '0;
    desc.offset_planes = '0;
    return desc;
  endfunction

  function automatic vx_pkg::enc_desc_t enc_expected(logic [31:0] desc0, logic [31:0] desc1);
    vx_pkg::enc_desc_t desc;
    desc.row_code = vx_pkg::code_e'(desc0[1:0]);
    desc.col_code = vx_pkg::code_e'(desc0[3:2]);
    desc.row_short = desc0[24:20];
    desc.col_short = desc0[29:25];
    desc.stride = 8'(desc1[7:0] % block_rows(desc0));
    desc.offset = 8'(desc1[15:8] % block_rows(desc0));
    desc.tag = desc1[31:16];
    desc.depth_en = 1'b0;
    desc.depth_code = vx_pkg::code_e'(2'd3);
    desc.depth_short = desc0[14:10];
    desc.stride_planes = '0;
    desc.offset_planes = '0;
    return desc;
  endfunction

  // A depth code field of 0 selects no third dimension. A 3D block holds at
  // most 65,536 positions, and its stride is coprime with n_c' and n_d'.
  function automatic logic depth_refused(logic [31:0] desc0, logic [31:0] desc1,
                                         logic [1:0] depth_field, logic [4:0] depth_short);
    int unsigned depth_length;
    int unsigned rows;
    int unsigned columns;
    if (depth_field == 2'd0) return 1'b0;
    if (depth_short > code_length(depth_field - 2'd1) / 16) return 1'b1;
    depth_length = code_length(depth_field - 2'd1) - 8 * int'(depth_short);
    rows = block_rows(desc0);
    columns = code_length(desc0[1:0]) - 8 * int'(desc0[24:20]);
    if (columns * rows * depth_length > 65536) return 1'b1;
    return common_divisor(desc1[7:0], depth_length) != 1;
  endfunction

  function automatic logic [31:0] with_layout(logic [31:0] base, int unsigned row_code,
                                              int unsigned col_code, int unsigned row_short,
                                              int unsigned col_short);
    return (base & ~DEC0_LAYOUT_MASK) | {2'd0, 5'(col_short), 5'(row_short), 16'd0, 2'(col_code),
                                         2'(row_code)};
  endfunction

  // A named case into an empty queue, with the level edges, ERROR and the
  // queued descriptor. The expected refusal is given and must match the rules.
  task automatic push_case(input logic encoder, input logic [31:0] desc0, input logic [31:0] desc1,
                           input logic expect_refused, input string what);
    logic [31:0] invalid_bit;
    int unsigned push_cycle;
    invalid_bit = encoder ? ERR_ENC_INVALID : ERR_DEC_INVALID;
    check($sformatf("refusal rules agree on %s", what), 32'(encoder ? layout_refused(desc0, desc1
          ) : dec_refused(desc0, desc1)), 32'(expect_refused));
    write_reg(encoder ? ENC_DESC0 : DEC_DESC0, desc0);
    write_reg(encoder ? ENC_DESC1 : DEC_DESC1, desc1);
    write_reg(encoder ? ENC_PUSH : DEC_PUSH, 32'h0);
    push_cycle = done_cycle;
    check_push_edge(what, encoder, push_cycle, 3'd0, 3'(!expect_refused));
    read_check(ERROR, expect_refused ? invalid_bit : 32'h0);
    read_check(QUEUE_LEVEL, expect_refused ? 32'h0 : encoder ? 32'h100 : 32'h1);
    if (expect_refused) begin
      write_reg(ERROR, invalid_bit);
    end else if (encoder) begin
      check($sformatf("queued encoder descriptor, %s", what), 32'(enc_head == enc_expected(
            desc0, desc1)), 32'd1);
    end else begin
      check($sformatf("queued decoder descriptor, %s", what), 32'(dec_head == dec_expected(
            desc0, desc1)), 32'd1);
    end
    read_check(encoder ? ENC_DESC0 : DEC_DESC0, desc0);
    read_check(encoder ? ENC_DESC1 : DEC_DESC1, desc1);
    drain_queues();
    $display("checked %s push: %s", encoder ? "encoder" : "decoder", what);
  endtask

  // One push of a sweep, while the queues are drained as they fill. Only
  // DESC1 is written, so DESC0 must be staged already.
  task automatic push_sweep(input logic encoder, input logic [31:0] desc0,
                            input logic [31:0] desc1);
    logic refused;
    logic [31:0] invalid_bit;
    logic [31:0] error_bits;
    int unsigned pushes_before;
    refused = encoder ? layout_refused(desc0, desc1) : dec_refused(desc0, desc1);
    invalid_bit = encoder ? ERR_ENC_INVALID : ERR_DEC_INVALID;
    write_reg(encoder ? ENC_DESC1 : DEC_DESC1, desc1);
    pushes_before = encoder ? enc_pushes : dec_pushes;
    write_reg(encoder ? ENC_PUSH : DEC_PUSH, 32'h0);
    read_value(ERROR, error_bits);
    check($sformatf("ERROR after push of %h %h", desc0, desc1), error_bits,
          refused ? invalid_bit : 32'h0);
    check($sformatf("pushes after %h %h", desc0, desc1),
          (encoder ? enc_pushes : dec_pushes) - pushes_before, 32'(!refused));
    if (refused) begin
      write_reg(ERROR, invalid_bit);
    end else if (encoder) begin
      check($sformatf("pushed encoder descriptor %h %h", desc0, desc1),
            32'(enc_pushed == enc_expected(desc0, desc1)), 32'd1);
    end else begin
      check($sformatf("pushed decoder descriptor %h %h", desc0, desc1),
            32'(dec_pushed == dec_expected(desc0, desc1)), 32'd1);
    end
  endtask

  // A refused row-only push between two accepted ones, with ERROR, the level
  // and both queued descriptors in order.
  task automatic row_only_between(input logic [31:0] desc0, input logic [vx_pkg::MAX_N-1:0] map,
                                  input string what);
    vx_pkg::dec_desc_t first_desc;
    vx_pkg::dec_desc_t second_desc;
    logic [31:0] desc1;
    int unsigned pushes_before;
    desc1 = {16'($urandom), 8'($urandom), 8'($urandom)};
    write_row_map(random_rows(0, 128));
    check($sformatf("refusal rules agree on %s", what), 32'(dec_refused(DEC0_ROW_ONLY, desc1)),
          32'd0);
    write_reg(DEC_DESC0, DEC0_ROW_ONLY);
    write_reg(DEC_DESC1, desc1);
    first_desc = dec_expected(DEC0_ROW_ONLY, desc1);
    write_reg(DEC_PUSH, 32'h0);
    read_check(QUEUE_LEVEL, 32'd1);

    desc1 = {16'($urandom), 8'($urandom), 8'($urandom)};
    write_row_map(map);
    write_reg(DEC_DESC0, desc0);
    write_reg(DEC_DESC1, desc1);
    check($sformatf("refusal rules agree on %s", what), 32'(dec_refused(desc0, desc1)), 32'd1);
    pushes_before = dec_pushes;
    write_reg(DEC_PUSH, 32'h0);
    check_push_edge(what, 1'b0, done_cycle, 3'd1, 3'd1);
    check($sformatf("pushes after %s", what), dec_pushes - pushes_before, 32'd0);
    read_check(ERROR, ERR_DEC_INVALID);
    read_check(QUEUE_LEVEL, 32'd1);
    write_reg(ERROR, ERR_DEC_INVALID);
    for (int unsigned w = 0; w < 8; w++) begin
      read_check(DEC_ROW_MAP0 + 12'(4 * w), map[32*w+:32]);
    end

    desc1 = {16'($urandom), 8'($urandom), 8'($urandom)};
    write_row_map(random_rows(0, 128));
    write_reg(DEC_DESC0, DEC0_ROW_ONLY);
    write_reg(DEC_DESC1, desc1);
    second_desc = dec_expected(DEC0_ROW_ONLY, desc1);
    write_reg(DEC_PUSH, 32'h0);
    read_check(ERROR, 32'h0);
    read_check(QUEUE_LEVEL, 32'd2);
    check($sformatf("descriptor queued before %s", what), 32'(dec_head == first_desc), 32'd1);
    pop_dec_in_access = 1'b1;
    read_check(QUEUE_LEVEL, 32'd2);
    pop_dec_in_access = 1'b0;
    check($sformatf("descriptor queued after %s", what), 32'(dec_head == second_desc), 32'd1);
    drain_queues();
    $display("checked row-only refusal between accepted pushes: %s", what);
  endtask

  // A push two cycles after the write that decides it, the closest that APB
  // allows, into an empty queue.
  task automatic push_right_after(input logic [11:0] address, input logic [31:0] data,
                                  input logic [31:0] desc0, input logic [31:0] desc1,
                                  input string what);
    logic refused;
    write_reg(address, data);
    if (address >= DEC_ROW_MAP0 && address < DEC_ROW_MAP0 + 12'h20) begin
      staged_row_map[32*((address-DEC_ROW_MAP0)/4)+:32] = data;
    end
    refused = dec_refused(desc0, desc1);
    write_next(DEC_PUSH, 32'h0);
    check_push_edge(what, 1'b0, done_cycle, 3'd0, 3'(!refused));
    read_check(ERROR, refused ? ERR_DEC_INVALID : 32'h0);
    if (refused) begin
      write_reg(ERROR, ERR_DEC_INVALID);
    end else begin
      check($sformatf("queued decoder descriptor, %s", what), 32'(dec_head == dec_expected(
            desc0, desc1)), 32'd1);
    end
    drain_queues();
    $display("checked push right after a write: %s (%s)", what, refused ? "refused" : "accepted");
  endtask

  task automatic drain_queues();
    @(negedge clk);
    drain = 1'b1;
    repeat (vx_pkg::QUEUE_DEPTH) @(negedge clk);
    drain = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    logic [31:0] high;
    logic error;
    vx_pkg::status_t status_a;
    vx_pkg::status_t status_b;
    vx_pkg::status_t status_c;
    int unsigned start_cycle;
    vx_pkg::dec_desc_t expected_desc;
    vx_pkg::status_t hint_status;
    vx_pkg::status_t hint_next;
    logic [31:0] blocks_expected;
    logic [31:0] hinted_expected;
    logic [31:0] failed_expected;
    vx_pkg::status_t fail_status;

    if (!$value$plusargs("test=%s", test_name)) test_name = "apb_regs";
    errors = 0;
    checks = 0;
    cycle = 0;
    dec_pushes = 0;
    enc_pushes = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pop_dec_in_access = 1'b0;
    pop_enc_in_access = 1'b0;
    drain = 1'b0;
    sent_in_access = 1'b0;
    framing_in_access = 1'b0;
    enc_sent_in_access = 1'b0;
    returned_in_setup = 1'b0;
    returned_pulse = 1'b0;
    status_pulse = 1'b0;
    enc_sent_pulse = 1'b0;
    framing_pulse = 1'b0;
    sent_status = '0;
    staged_row_map = '0;
    enc_framing_tag = '0;
    enable_value = '0;
    enable_start = '0;
    enable_running = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);

    // access in the first cycle after reset
    rst_n = 1'b1;
    start_cycle = cycle;
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = ID;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (!done_seen);
    psel = 1'b0;
    penable = 1'b0;
    check("ID read in the first cycle after reset", done_rdata, 32'h5658_0105);
    check("first access waits for ready", 32'(done_cycle - start_cycle >= 2), 32'd1);

    // identification
    read_check(CONFIG, 32'h0000_0410);
    write_reg(ID, 32'hffff_ffff);
    read_check(ID, 32'h5658_0105);

    // staging registers keep every bit, and the row map reads back from reset
    for (int unsigned w = 0; w < 8; w++) read_check(DEC_ROW_MAP0 + 12'(4 * w), 32'h0);
    for (int unsigned i = 0; i < 15; i++) begin
      logic [11:0] address;
      address = (i < 5) ? DEC_DESC0 + 12'(4 * i) : (i < 7) ? ENC_DESC0 + 12'(4 * (i - 5)) :
          DEC_ROW_MAP0 + 12'(4 * (i - 7));
      data = $urandom;
      if (i >= 7) staged_row_map[32*(i-7)+:32] = data;
      write_reg(address, data);
      read_check(address, data);
    end
    for (int unsigned w = 0; w < 8; w++) begin
      read_check(DEC_ROW_MAP0 + 12'(4 * w), staged_row_map[32*w+:32]);
    end
    for (int unsigned w = 0; w < 8; w++) begin
      data = $urandom;
      staged_row_map[32*(7-w)+:32] = data;
      write_reg(DEC_ROW_MAP0 + 12'(4 * (7 - w)), data);
    end
    for (int unsigned w = 0; w < 8; w++) begin
      read_check(DEC_ROW_MAP0 + 12'(4 * w), staged_row_map[32*w+:32]);
    end
    read_check(DEC_PUSH, 32'h0);
    read_check(ENC_PUSH, 32'h0);

    // valid decoder push lands in the queue as staged
    write_reg(DEC_DESC2, 32'h0015_0123);
    write_reg(DEC_DESC3, 32'h8765_4321);
    write_reg(DEC_DESC4, 32'h1234_5678);
    dec_push_expect(DEC0_VALID, 32'hbeef_2a07, 32'h0, "valid");
    expected_desc = '{
        depth_en: 1'b0,
        depth_code: vx_pkg::code_e'(2'd3),
        depth_short: 5'd0,
        offset_planes: '0,
        stride_planes: '0,
        row_map: staged_row_map,
        row_only: 1'b0,
        tracks_minus_one: 5'd0,
        hint_en: 1'b0,
        return_en: 1'b0,
        col_short: 5'd0,
        row_short: 5'd0,
        beta_table: 32'h1234_5678,
        alpha_table: 32'h8765_4321,
        skip_threshold: 5'h15,
        reduce_threshold: 10'h123,
        tag: 16'hbeef,
        offset: 8'h2a,
        stride: 8'h07,
        reduce_en: 1'b1,
        skip_en: 1'b1,
        early_term_en: 1'b1,
        reduced_p: 3'd3,
        p: 3'd4,
        max_half_iters: 4'd6,
        col_code: vx_pkg::CODE_N64,
        row_code: vx_pkg::CODE_N128
    };
    check("queued descriptor", 32'(dec_head == expected_desc), 32'd1);

    // every refused field
    dec_push_expect((DEC0_VALID & ~32'h3) | 32'h3, 32'h1, ERR_DEC_INVALID, "reserved row code");
    dec_push_expect((DEC0_VALID & ~32'hc) | 32'hc, 32'h1, ERR_DEC_INVALID, "reserved column code");
    dec_push_expect((DEC0_VALID & ~32'h700) | 32'h200, 32'h1, ERR_DEC_INVALID, "p of 2");
    dec_push_expect((DEC0_VALID & ~32'h700) | 32'h600, 32'h1, ERR_DEC_INVALID, "p of 6");
    dec_push_expect((DEC0_VALID & ~32'h7700) | 32'h0000, 32'h1, ERR_DEC_INVALID, "p of 0");
    dec_push_expect((DEC0_VALID & ~32'h7000) | 32'h2000, 32'h1, ERR_DEC_INVALID, "reduced p of 2");
    dec_push_expect((DEC0_VALID & ~32'h7000) | 32'h5000, 32'h1, ERR_DEC_INVALID,
                    "reduced p above p");
    dec_push_expect((DEC0_VALID & ~32'h7000 & ~32'h4_0000) | 32'h7000, 32'h1, ERR_DEC_INVALID,
                    "reduced p of 7 with reduction off");
    dec_push_expect((DEC0_VALID & ~32'hf0) | 32'h90, 32'h1, ERR_DEC_INVALID,
                    "nine half-iterations");
    dec_push_expect((DEC0_VALID & ~32'hf0) | 32'hf0, 32'h1, ERR_DEC_INVALID,
                    "fifteen half-iterations");
    dec_push_expect(DEC0_VALID, 32'h2, ERR_DEC_INVALID, "even stride");
    dec_push_expect((DEC0_VALID & ~32'h77f0) | 32'h5580, 32'h3, 32'h0,
                    "p 5, reduced p 5, 8 half-iterations");
    dec_push_expect((DEC0_VALID & ~32'h77f0) | 32'h3300, 32'hff, 32'h0,
                    "p 3, reduced p 3, 0 half-iterations");

    // full queue, then full and invalid together
    dec_push_expect(DEC0_VALID, 32'h1, 32'h0, "fourth entry");
    dec_push_expect(DEC0_VALID, 32'h1, ERR_DEC_FULL, "full queue");
    dec_push_expect(DEC0_VALID, 32'h0, ERR_DEC_FULL | ERR_DEC_INVALID,
                    "full queue and even stride");

    // a push to a full queue is refused even when an entry leaves in that cycle
    write_reg(DEC_DESC1, 32'h1);
    pop_dec_in_access = 1'b1;
    write_reg(DEC_PUSH, 32'h0);
    pop_dec_in_access = 1'b0;
    check_push_edge("push to a full queue with a pop", 1'b0, done_cycle, 3'd3, 3'd3);
    read_check(ERROR, ERR_DEC_FULL);
    read_check(QUEUE_LEVEL, 32'd3);
    write_reg(ERROR, 32'hffff_ffff);

    // push and pop in one cycle below full
    write_reg(DEC_DESC1, 32'h7777_0001);
    pop_dec_in_access = 1'b1;
    write_reg(DEC_PUSH, 32'h0);
    pop_dec_in_access = 1'b0;
    check_push_edge("push with a pop below full", 1'b0, done_cycle, 3'd2, 3'd3);
    read_check(ERROR, 32'h0);
    read_check(QUEUE_LEVEL, 32'd3);

    // back-to-back pushes into the last free entry, where the second access
    // must already find the queue full
    write_reg(DEC_PUSH, 32'h0);
    start_cycle = done_cycle;
    write_next(DEC_PUSH, 32'h0);
    check("second push two cycles after the first", done_cycle - start_cycle, 32'd2);
    check_push_edge("back-to-back push", 1'b0, start_cycle, 3'd3, 3'd4);
    read_check(ERROR, ERR_DEC_FULL);
    read_check(QUEUE_LEVEL, 32'd4);
    write_reg(ERROR, ERR_DEC_FULL);
    drain_queues();
    read_check(QUEUE_LEVEL, 32'd0);

    // encoder pushes
    write_reg(ENC_DESC0, 32'h0000_0009);
    write_reg(ENC_DESC1, 32'h1234_0503);
    write_reg(ENC_PUSH, 32'h0);
    check_push_edge("encoder push", 1'b1, done_cycle, 3'd0, 3'd1);
    read_check(QUEUE_LEVEL, 32'h100);
    check("queued encoder descriptor",
          32'(enc_head == vx_pkg::enc_desc_t'({1'b0, 2'd3, 5'd0, 3'd0, 3'd0, 5'd0, 5'd0, 16'h1234, 8'h05, 8'h03,
                                               2'd2, 2'd1})),
          32'd1);
    write_reg(ENC_DESC0, 32'h0000_0003);
    write_reg(ENC_PUSH, 32'h0);
    read_check(ERROR, ERR_ENC_INVALID);
    write_reg(ENC_DESC0, 32'h0000_000c);
    write_reg(ENC_PUSH, 32'h0);
    write_reg(ENC_DESC0, 32'h0000_0009);
    write_reg(ENC_DESC1, 32'h1234_0504);
    write_reg(ENC_PUSH, 32'h0);
    read_check(QUEUE_LEVEL, 32'h100);
    write_reg(ERROR, ERR_ENC_INVALID);
    write_reg(ENC_DESC1, 32'h1234_0501);
    for (int unsigned i = 0; i < 3; i++) write_reg(ENC_PUSH, 32'h0);
    read_check(QUEUE_LEVEL, 32'h400);
    read_check(ERROR, 32'h0);
    write_reg(ENC_PUSH, 32'h0);
    read_check(ERROR, ERR_ENC_FULL);
    read_check(QUEUE_LEVEL, 32'h400);
    drain_queues();

    // shortening of each code: 0, 1, the maximum, one above and the largest field
    write_reg(ERROR, 32'hffff_ffff);
    write_reg(DEC_DESC2, DEC2_STAGED);
    write_reg(DEC_DESC3, DEC3_STAGED);
    write_reg(DEC_DESC4, DEC4_STAGED);
    for (int unsigned code = 0; code < 3; code++) begin
      int unsigned limit;
      limit = code_length(2'(code)) / 16;
      for (int unsigned i = 0; i < 5; i++) begin
        int unsigned shortening;
        logic refused;
        case (i)
          0: shortening = 0;
          1: shortening = 1;
          2: shortening = limit;
          3: shortening = limit + 1;
          default: shortening = 31;
        endcase
        refused = shortening > limit;
        push_case(1'b0, with_layout(DEC0_VALID, code, 2, shortening, 0), 32'h0101_0101, refused,
                  $sformatf("row code %0d shortened by %0d", code, shortening));
        push_case(1'b0, with_layout(DEC0_VALID, 2, code, 0, shortening), 32'h0102_0101, refused,
                  $sformatf("column code %0d shortened by %0d", code, shortening));
        push_case(1'b1, with_layout(32'h0, code, 1, shortening, 0), 32'h0103_0101, refused,
                  $sformatf("row code %0d shortened by %0d", code, shortening));
        push_case(1'b1, with_layout(32'h0, 0, code, 0, shortening), 32'h0104_0101, refused,
                  $sformatf("column code %0d shortened by %0d", code, shortening));
      end
    end

    // strides against n_c', and the interleave reduced on push
    for (int unsigned encoder = 0; encoder < 2; encoder++) begin
      logic [31:0] base;
      base = (encoder == 1) ? 32'h0 : DEC0_VALID;
      push_case(1'(encoder), with_layout(base, 0, 1, 0, 1), 32'h0200_0003, 1'b1,
                "stride 3, 120 rows");
      push_case(1'(encoder), with_layout(base, 0, 2, 0, 7), 32'h0201_0005, 1'b1,
                "stride 5, 200 rows");
      push_case(1'(encoder), with_layout(base, 0, 1, 0, 0), 32'h0202_0003, 1'b0,
                "stride 3, 128 rows");
      push_case(1'(encoder), with_layout(base, 0, 2, 0, 1), 32'h0203_005d, 1'b1,
                "stride 93, 248 rows");
      push_case(1'(encoder), with_layout(base, 0, 2, 0, 1), 32'h0204_0003, 1'b0,
                "stride 3, 248 rows");
      push_case(1'(encoder), with_layout(base, 0, 0, 0, 3), 32'h0205_0019, 1'b1,
                "stride 25, 40 rows");
      push_case(1'(encoder), with_layout(base, 0, 0, 0, 4), 32'h0206_ffff, 1'b0,
                "stride 255 and offset 255, 32 rows");
      write_reg((encoder == 1) ? ENC_DESC0 : DEC_DESC0, with_layout(base, 0, 1, 0, 1));
      write_reg((encoder == 1) ? ENC_DESC1 : DEC_DESC1, 32'h0207_fa83);
      write_reg((encoder == 1) ? ENC_PUSH : DEC_PUSH, 32'h0);
      read_check(QUEUE_LEVEL, (encoder == 1) ? 32'h100 : 32'h1);
      check("stride 131 queued for 120 rows",
            32'((encoder == 1) ? enc_head.stride : dec_head.stride), 32'd11);
      check("offset 250 queued for 120 rows",
            32'((encoder == 1) ? enc_head.offset : dec_head.offset), 32'd10);
      read_check((encoder == 1) ? ENC_DESC1 : DEC_DESC1, 32'h0207_fa83);
      drain_queues();
      push_case(1'(encoder), with_layout(base, 1, 2, 16, 16), 32'h0208_0009, 1'b1,
                "row shortening 16 of (128,120)");
    end

    // DEC_DESC0 bit 19 is the return enable
    push_case(1'b0, DEC0_VALID | 32'h0008_0000, 32'h0300_0007, 1'b0, "return enabled");
    write_reg(DEC_DESC0, DEC0_VALID | 32'h0008_0000);
    write_reg(DEC_PUSH, 32'h0);
    repeat (2) @(negedge clk);
    check("queued descriptor present", 32'(dec_valid), 32'd1);
    check("return enable of the queued descriptor", 32'(dec_head.return_en), 32'd1);
    drain_queues();
    write_reg(DEC_DESC0, DEC0_VALID);
    write_reg(DEC_PUSH, 32'h0);
    repeat (2) @(negedge clk);
    check("queued descriptor present", 32'(dec_valid), 32'd1);
    check("return enable of the queued descriptor", 32'(dec_head.return_en), 32'd0);
    drain_queues();
    push_case(1'b0, (DEC0_VALID & ~32'hf0) | 32'h0008_0090, 32'h0301_0007, 1'b1,
              "return enabled, nine half-iterations");

    // DEC_DESC0 bit 30 is the hint enable, DEC_DESC2 bits 28:24 the track count minus one
    for (int unsigned i = 0; i < 12; i++) begin
      logic [31:0] desc0;
      logic [31:0] desc1;
      logic [31:0] desc2;
      logic [ 4:0] tracks;
      case (i / 2)
        0: tracks = 5'd0;
        1: tracks = 5'd1;
        2: tracks = 5'd30;
        3: tracks = 5'd31;
        default: tracks = 5'($urandom);
      endcase
      desc0 = DEC0_VALID | {1'b0, 1'(i % 2), 30'd0};
      desc1 = {16'($urandom), 8'($urandom), 8'h07};
      desc2 = ($urandom & ~32'hdf00_0000) | {3'd0, tracks, 24'd0};
      expected_desc = dec_expected(desc0, desc1);
      expected_desc.depth_short = desc2[14:10];
      expected_desc.reduce_threshold = desc2[9:0];
      expected_desc.skip_threshold = desc2[20:16];
      expected_desc.tracks_minus_one = tracks;
      write_reg(DEC_DESC0, desc0);
      write_reg(DEC_DESC1, desc1);
      write_reg(DEC_DESC2, desc2);
      write_reg(DEC_PUSH, 32'h0);
      repeat (2) @(negedge clk);
      check("queued descriptor present", 32'(dec_valid), 32'd1);
      check($sformatf("hint enable of the queued descriptor, case %0d", i), 32'(dec_head.hint_en),
            32'(i % 2));
      check($sformatf("track count of the queued descriptor, case %0d", i),
            32'(dec_head.tracks_minus_one), 32'(tracks));
      check($sformatf("queued descriptor with hint fields, case %0d", i),
            32'(dec_head == expected_desc), 32'd1);
      read_check(ERROR, 32'h0);
      read_check(DEC_DESC0, desc0);
      read_check(DEC_DESC2, desc2);
      drain_queues();
    end
    write_reg(DEC_DESC2, DEC2_STAGED);
    $display("checked hint enable and track count");

    // row-only refusals, each alone between accepted pushes
    row_only_between(DEC0_ROW_ONLY | 32'h0008_0000, random_rows(0, 128), "return enabled");
    row_only_between((DEC0_ROW_ONLY & ~32'hf0) | 32'h20, random_rows(0, 128),
                     "two half-iterations");
    row_only_between((DEC0_ROW_ONLY & ~32'hf0) | 32'h80, random_rows(0, 128),
                     "eight half-iterations");
    row_only_between(DEC0_ROW_ONLY, '0, "empty map");
    row_only_between(DEC0_ROW_ONLY, 256'(1) << 128, "row 128 of 128 rows");
    row_only_between(DEC0_ROW_ONLY, random_rows(0, 128) | (256'(1) << 255),
                     "rows below 128 and row 255");
    row_only_between(with_layout(DEC0_ROW_ONLY, 2, 1, 0, 1), 256'(1) << 120, "row 120 of 120 rows");
    row_only_between(DEC0_ROW_ONLY | 32'h0008_00f0, '0,
                     "return, fifteen half-iterations and an empty map together");

    // the other refusals still apply in row-only mode
    row_only_between((DEC0_ROW_ONLY & ~32'h700) | 32'h200, random_rows(0, 128), "row-only, p of 2");
    row_only_between(DEC0_ROW_ONLY | 32'h3, random_rows(0, 128), "row-only, reserved row code");
    row_only_between(with_layout(DEC0_ROW_ONLY, 2, 1, 0, 9), random_rows(0, 56),
                     "row-only, column shortening 9 of (128,120)");

    // accepted row-only descriptors carry the staged map, and the staging keeps it
    for (int unsigned i = 0; i < 7; i++) begin
      logic [31:0] desc0;
      logic [31:0] desc1;
      logic [vx_pkg::MAX_N-1:0] map;
      string what;
      desc0 = DEC0_ROW_ONLY;
      desc1 = {16'h0500 + 16'(i), 8'($urandom), 8'($urandom)};
      case (i)
        0: begin
          desc0 = DEC0_ROW_ONLY & ~32'hf0;
          map   = random_rows(0, 128);
          what  = "row-only, zero half-iterations";
        end
        1: begin
          desc1[7:0] = 8'h02;
          map = random_rows(0, 128);
          what = "row-only, even stride";
        end
        2: begin
          desc0 = with_layout(DEC0_ROW_ONLY, 2, 1, 0, 1);
          desc1[7:0] = 8'h03;
          map = random_rows(0, 120);
          what = "row-only, stride 3 with 120 rows";
        end
        3: begin
          map  = (256'(1) << 128) - 1;
          what = "row-only, every row listed";
        end
        4: begin
          map  = 256'(1) << 127;
          what = "row-only, row 127 of 128 rows";
        end
        5: begin
          map  = 256'(1);
          what = "row-only, row 0 alone";
        end
        default: begin
          desc0 = DEC0_ROW_ONLY | 32'h0004_0000;
          map   = random_rows(0, 128);
          what  = "row-only, skipping and reduction enabled";
        end
      endcase
      write_row_map(map);
      push_case(1'b0, desc0, desc1, 1'b0, what);
      for (int unsigned w = 0; w < 8; w++) begin
        read_check(DEC_ROW_MAP0 + 12'(4 * w), map[32*w+:32]);
      end
    end

    // without the row-only bit the map and the row-only limits are ignored
    write_row_map('0);
    push_case(1'b0, DEC0_VALID, 32'h0600_0007, 1'b0, "without row-only, empty map");
    write_row_map(256'(1) << 255);
    push_case(1'b0, DEC0_VALID | 32'h0008_0000, 32'h0601_0007, 1'b0,
              "without row-only, return enabled and row 255 of 64 rows");
    push_case(1'b0, DEC0_VALID, 32'h0602_0002, 1'b1, "without row-only, even stride");

    // the map against n_c' for every column code and shortening
    for (int unsigned code = 0; code < 3; code++) begin
      for (
          int unsigned shortening = 0; shortening <= code_length(2'(code)) / 16; shortening++
      ) begin
        int unsigned rows;
        logic [31:0] desc0;
        int unsigned row_code;
        rows = code_length(2'(code)) - 8 * shortening;
        row_code = $urandom_range(0, 2);
        desc0 = with_layout(
            DEC0_ROW_ONLY,
            row_code,
            code,
            $urandom_range(
                0, code_length(2'(row_code)) / 16
            ),
            shortening
        );
        for (int unsigned i = 0; i < 5; i++) begin
          logic [vx_pkg::MAX_N-1:0] map;
          logic refused;
          string what;
          refused = 1'b0;
          case (i)
            0: begin
              map  = 256'(1) << (rows - 1);
              what = "last row";
            end
            1: begin
              map = 256'(1) << ((rows < vx_pkg::MAX_N) ? rows : rows - 1);
              refused = rows < vx_pkg::MAX_N;
              what = "row n_c'";
            end
            2: begin
              map  = random_rows(0, rows);
              what = "random rows below n_c'";
            end
            3: begin
              map = random_rows(0, rows);
              if (rows < vx_pkg::MAX_N) map[$urandom_range(rows, vx_pkg::MAX_N-1)] = 1'b1;
              refused = rows < vx_pkg::MAX_N;
              what = "random rows and one at or above n_c'";
            end
            default: begin
              map = random_rows((rows < vx_pkg::MAX_N) ? rows : 0, vx_pkg::MAX_N);
              refused = rows < vx_pkg::MAX_N;
              what = "rows at or above n_c' only";
            end
          endcase
          write_row_map(map);
          push_case(1'b0, desc0, {16'($urandom), 8'($urandom), 8'($urandom)}, refused, $sformatf(
                    "row-only, %0d rows, %s", rows, what));
        end
      end
    end

    // pushes two cycles after the write that decides them
    write_row_map(random_rows(0, 128));
    write_reg(DEC_DESC0, DEC0_ROW_ONLY);
    write_reg(DEC_DESC1, 32'h0700_0001);
    push_right_after(DEC_ROW_MAP0 + 12'h1c, 32'h8000_0000, DEC0_ROW_ONLY, 32'h0700_0001,
                     "row 255 listed");
    push_right_after(DEC_ROW_MAP0 + 12'h1c, 32'h0, DEC0_ROW_ONLY, 32'h0700_0001, "row 255 cleared");
    write_row_map(256'(1) << 70);
    push_right_after(DEC_ROW_MAP0 + 12'h8, 32'h0, DEC0_ROW_ONLY, 32'h0700_0001, "row 70 cleared");
    push_right_after(DEC_ROW_MAP0 + 12'h8, 32'h40, DEC0_ROW_ONLY, 32'h0700_0001, "row 70 listed");
    write_row_map(256'(1) << 127);
    push_right_after(DEC_DESC0, with_layout(DEC0_ROW_ONLY, 2, 1, 0, 1), with_layout(
                     DEC0_ROW_ONLY, 2, 1, 0, 1), 32'h0700_0001, "column shortened under row 127");
    push_right_after(DEC_DESC0, DEC0_ROW_ONLY, DEC0_ROW_ONLY, 32'h0700_0001,
                     "column restored under row 127");
    write_row_map(256'(1) << 200);
    push_right_after(DEC_DESC0, DEC0_ROW_ONLY & ~32'h8000_0000, DEC0_ROW_ONLY & ~32'h8000_0000,
                     32'h0700_0001, "row-only cleared under row 200 of 128 rows");
    push_right_after(DEC_DESC0, DEC0_ROW_ONLY, DEC0_ROW_ONLY, 32'h0700_0001,
                     "row-only set under row 200 of 128 rows");

    // a refused row-only push into a full queue sets both bits
    write_row_map(random_rows(0, 128));
    write_reg(DEC_DESC0, DEC0_ROW_ONLY);
    for (int unsigned i = 0; i < vx_pkg::QUEUE_DEPTH; i++) write_reg(DEC_PUSH, 32'h0);
    read_check(QUEUE_LEVEL, 32'd4);
    read_check(ERROR, 32'h0);
    dec_push_expect(DEC0_ROW_ONLY | 32'h0008_0000, 32'h0800_0001, ERR_DEC_FULL | ERR_DEC_INVALID,
                    "row-only with the return enabled, full queue");
    drain_queues();
    read_check(QUEUE_LEVEL, 32'd0);
    write_reg(DEC_DESC0, DEC0_VALID);
    write_reg(DEC_DESC1, 32'h1);
    $display("checked row-only descriptors");

    // every stride and a random offset for each column shortening
    drain = 1'b1;
    for (int unsigned encoder = 0; encoder < 2; encoder++) begin
      for (int unsigned code = 0; code < 3; code++) begin
        for (
            int unsigned shortening = 0; shortening <= code_length(2'(code)) / 16 + 1; shortening++
        ) begin
          logic [31:0] desc0;
          int unsigned row_code;
          row_code = $urandom_range(0, 2);
          desc0 = with_layout(
              (encoder == 1) ? 32'h0 : DEC0_VALID,
              row_code,
              code,
              $urandom_range(
                  0, code_length(2'(row_code)) / 16
              ),
              shortening
          );
          desc0[31:30] = (encoder == 1) ? 2'd0 : 2'($urandom);
          if (encoder == 0) desc0[19] = 1'($urandom);
          if (encoder == 0 && desc0[31]) begin
            desc0[19]  = 1'b0;
            desc0[7:4] = 4'($urandom_range(0, 1));
            write_row_map(random_rows(0, block_rows(desc0)));
          end
          write_reg((encoder == 1) ? ENC_DESC0 : DEC_DESC0, desc0);
          for (int unsigned stride = 0; stride < 256; stride++) begin
            push_sweep(1'(encoder), desc0, {16'($urandom), 8'($urandom), 8'(stride)});
          end
        end
      end
      $display("checked %s stride sweep", (encoder == 1) ? "encoder" : "decoder");
    end
    drain = 1'b0;
    read_check(QUEUE_LEVEL, 32'h0);
    read_check(ERROR, 32'h0);

    // third dimension: random shapes on both queues, each push against the
    // size limit, the depth shortening and the stride rule, and the queued
    // depth fields and plane quotients of every accepted push
    for (int unsigned encoder = 0; encoder < 2; encoder++) begin
      int unsigned accepted;
      int unsigned refused;
      accepted = 0;
      refused  = 0;
      for (int unsigned i = 0; i < 400; i++) begin
        logic [31:0] desc0;
        logic [31:0] desc1;
        logic [31:0] desc2;
        logic [1:0] depth_field;
        logic [4:0] depth_short;
        logic expect_refused;
        int unsigned row_code;
        int unsigned col_code;
        int unsigned rows;
        int unsigned push_cycle;
        // mostly shapes of 32 to 48 positions a side, which fit the limit
        // about half of the time, and otherwise any code and shortening
        row_code = $urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : 0;
        col_code = $urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : 0;
        depth_field = $urandom_range(0, 7) == 0 ? 2'($urandom_range(0, 3)) : 2'd1;
        depth_short = (depth_field == 2'd1 && $urandom_range(0, 3) != 0) ? 5'($urandom_range(2, 4))
            : 5'($urandom_range(0, 17));
        desc0 = with_layout(
            (encoder == 1) ? 32'h0 : DEC0_VALID,
            row_code,
            col_code,
            (row_code == 0) ? $urandom_range(2, 4) : $urandom_range(0, 17),
            (col_code == 0) ? $urandom_range(2, 4) : $urandom_range(0, 17)
        );
        desc1 = {16'($urandom), 8'($urandom), 8'($urandom) | 8'($urandom_range(0, 7) != 0)};
        desc2 = {depth_field, DEC2_STAGED[29:15], depth_short, DEC2_STAGED[9:0]};
        if (encoder == 1) begin
          desc0[31:30] = depth_field;
          desc0[14:10] = depth_short;
        end
        expect_refused = layout_refused(desc0, desc1) || depth_refused(
            desc0, desc1, depth_field, depth_short
        );
        if (encoder == 0) begin
          write_reg(DEC_DESC2, desc2);
          staged_dec2 = desc2;
          expect_refused = expect_refused || dec_refused(desc0, desc1);
        end
        write_reg((encoder == 1) ? ENC_DESC0 : DEC_DESC0, desc0);
        write_reg((encoder == 1) ? ENC_DESC1 : DEC_DESC1, desc1);
        write_reg((encoder == 1) ? ENC_PUSH : DEC_PUSH, 32'h0);
        push_cycle = done_cycle;
        check_push_edge("3D push", encoder[0], push_cycle, 3'd0, 3'(!expect_refused));
        read_check(ERROR, expect_refused ? (encoder == 1 ? ERR_ENC_INVALID : ERR_DEC_INVALID) : 32'h0);
        rows = block_rows(desc0);
        if (expect_refused) begin
          refused++;
          write_reg(ERROR, (encoder == 1) ? ERR_ENC_INVALID : ERR_DEC_INVALID);
        end else if (encoder == 1) begin
          vx_pkg::enc_desc_t expected;
          accepted++;
          expected = enc_expected(desc0, desc1);
          expected.depth_en = depth_field != 2'd0;
          expected.depth_code = vx_pkg::code_e'(depth_field - 2'd1);
          expected.stride_planes = (depth_field != 2'd0) ? 3'(desc1[7:0] / rows) : '0;
          expected.offset_planes = (depth_field != 2'd0) ? 3'(desc1[15:8] / rows) : '0;
          check($sformatf("queued 3D encoder descriptor %h %h", desc0, desc1), 32'(enc_head == expected),
                32'd1);
        end else begin
          vx_pkg::dec_desc_t expected;
          accepted++;
          expected = dec_expected(desc0, desc1);
          expected.depth_en = depth_field != 2'd0;
          expected.depth_code = vx_pkg::code_e'(depth_field - 2'd1);
          expected.depth_short = depth_short;
          expected.stride_planes = (depth_field != 2'd0) ? 3'(desc1[7:0] / rows) : '0;
          expected.offset_planes = (depth_field != 2'd0) ? 3'(desc1[15:8] / rows) : '0;
          check($sformatf("queued 3D decoder descriptor %h %h %h", desc0, desc1, desc2),
                32'(dec_head == expected), 32'd1);
        end
        drain_queues();
      end
      check($sformatf("3D pushes accepted on queue %0d", encoder), 32'(accepted > 50), 32'd1);
      check($sformatf("3D pushes refused on queue %0d", encoder), 32'(refused > 50), 32'd1);
      $display("checked 3D pushes on queue %0d: %0d accepted, %0d refused", encoder, accepted, refused);
    end

    // a row-only descriptor with a depth code is refused, and without it taken
    write_row_map(random_rows(0, 32));
    staged_dec2 = {2'd1, DEC2_STAGED[29:15], 5'd4, DEC2_STAGED[9:0]};
    write_reg(DEC_DESC2, staged_dec2);
    push_case(1'b0, with_layout(DEC0_ROW_ONLY, 0, 0, 4, 4), 32'h0000_0003, 1'b1,
              "row-only with a depth code");
    staged_dec2 = DEC2_STAGED;
    write_reg(DEC_DESC2, staged_dec2);
    push_case(1'b0, with_layout(DEC0_ROW_ONLY, 0, 0, 4, 4), 32'h0000_0003, 1'b0,
              "row-only without a depth code");

    // write-one-to-clear, and a set in the cycle of the clear
    write_reg(ERROR, 32'hffff_ffff);
    write_reg(IRQ_STATUS, 32'hffff_ffff);
    @(negedge clk);
    enc_framing_tag = 16'h4242;
    framing_pulse   = 1'b1;
    @(negedge clk);
    framing_pulse = 1'b0;
    read_check(ERROR, ERR_ENC_FRAMING);
    read_check(ENC_FRAMING_TAG, 32'h4242);
    read_check(IRQ_STATUS, IRQ_ERROR);
    write_reg(ERROR, 32'h0);
    read_check(ERROR, ERR_ENC_FRAMING);
    enc_framing_tag   = 16'h5151;
    framing_in_access = 1'b1;
    write_reg(ERROR, ERR_ENC_FRAMING);
    framing_in_access = 1'b0;
    read_check(ERROR, ERR_ENC_FRAMING);
    read_check(ENC_FRAMING_TAG, 32'h5151);
    write_reg(ERROR, ERR_ENC_FRAMING);
    read_check(ERROR, 32'h0);
    enc_sent_in_access = 1'b1;
    write_reg(IRQ_STATUS, IRQ_ENC_DONE | IRQ_ERROR);
    enc_sent_in_access = 1'b0;
    read_check(IRQ_STATUS, IRQ_ENC_DONE);
    write_reg(IRQ_STATUS, IRQ_ENC_DONE);
    read_check(IRQ_STATUS, 32'h0);

    // interrupt output
    write_reg(IRQ_ENABLE, 32'hffff_fff4);
    read_check(IRQ_ENABLE, 32'h4);
    check("irq idle", 32'(irq), 32'd0);
    status_a = random_status();
    status_a.row_only = 1'b0;
    status_a.rows_valid = 1'b0;
    status_a.success = 1'b0;
    status_a.hinted_count = 17'h1_0000;
    pulse_status(status_a);
    read_check(IRQ_STATUS, IRQ_DEC_DONE | IRQ_DEC_FAIL);
    check("irq with masked status", 32'(irq), 32'd0);
    write_reg(IRQ_ENABLE, IRQ_DEC_FAIL);
    check("irq with enabled status", 32'(irq), 32'd1);
    write_reg(IRQ_STATUS, IRQ_DEC_FAIL);
    check("irq after clear", 32'(irq), 32'd0);
    @(negedge clk);
    enc_sent_pulse = 1'b1;
    @(negedge clk);
    enc_sent_pulse = 1'b0;
    write_reg(IRQ_ENABLE, IRQ_ENC_DONE);
    check("irq of an encoded block", 32'(irq), 32'd1);
    write_reg(IRQ_STATUS, 32'hf);
    write_reg(IRQ_ENABLE, 32'h0);

    // last status record and its shadow
    read_check(LAST_STATUS0, record_word(status_a, 0));
    status_b = random_status();
    status_b.hinted_count = '0;
    pulse_status(status_b);
    for (int unsigned w = 1; w < 24; w++) begin
      read_check(LAST_STATUS0 + 12'(4 * w), record_word(status_a, w));
    end
    read_check(LAST_STATUS0, record_word(status_b, 0));
    for (int unsigned w = 1; w < 24; w++) begin
      read_check(LAST_STATUS0 + 12'(4 * w), record_word(status_b, w));
    end
    status_c = random_status();
    sent_status = status_c;
    sent_in_access = 1'b1;
    read_check(LAST_STATUS0, record_word(status_b, 0));
    sent_in_access = 1'b0;
    read_check(LAST_STATUS0 + 12'h4, record_word(status_b, 1));
    read_check(LAST_STATUS0, record_word(status_c, 0));
    read_check(LAST_STATUS0 + 12'h54, record_word(status_c, 21));

    // enable counter halves
    enable_value = 64'h1111_2222_3333_4444;
    read_check(STAT_ENABLE_LO, 32'h3333_4444);
    enable_value = 64'h5555_6666_7777_8888;
    read_check(STAT_ENABLE_HI, 32'h1111_2222);
    read_check(STAT_ENABLE_LO, 32'h7777_8888);
    read_check(STAT_ENABLE_HI, 32'h5555_6666);

    // enable counter across the carries into bits 32 and 33
    for (int unsigned start = 0; start < 2; start++) begin
      logic [63:0] seen;
      logic [31:0] low;
      logic [31:0] high_word;
      @(negedge clk);
      enable_start = start == 0 ? 64'h0000_0000_ffff_fe00 : 64'h0000_0001_ffff_fe00;
      @(negedge clk);
      enable_running = 1'b1;
      for (int unsigned i = 0; i < 40; i++) begin
        read_value(STAT_ENABLE_LO, low);
        seen = done_enable;
        repeat ($urandom_range(0, 3)) @(negedge clk);
        read_value(STAT_ENABLE_HI, high_word);
        check("STAT_ENABLE_LO across the carry", low, seen[31:0]);
        check("STAT_ENABLE_HI across the carry", high_word, seen[63:32]);
      end
      check("enable count past the carry", 32'(seen[63:32] == 32'(start + 1)), 32'd1);
      enable_running = 1'b0;
    end

    // unmapped addresses
    for (int unsigned i = 0; i < 12; i++) begin
      logic [11:0] address;
      case (i)
        10: address = 12'h0BC;
        11: address = 12'h0E0;
        0: address = 12'h008;
        1: address = 12'h00C;
        2: address = 12'h028;
        3: address = 12'h03C;
        4: address = 12'h04C;
        5: address = 12'h058;
        6: address = 12'h088;
        7: address = 12'h0FC;
        8: address = 12'h160;
        default: address = 12'hFFC;
      endcase
      transfer(1'b0, address, 32'h0, data, error);
      check($sformatf("pslverr of read of %h", address), 32'(error), 32'd1);
      check($sformatf("read of %h", address), data, 32'h0);
      transfer(1'b1, address, 32'hffff_ffff, data, error);
      check($sformatf("pslverr of write to %h", address), 32'(error), 32'd1);
    end
    read_check(IRQ_ENABLE, 32'h0);
    read_check(ERROR, 32'h0);

    // statistics, counted before the read and saturating
    read_check(STAT_DEC_BLOCKS, 32'd3);
    read_check(STAT_DEC_FAILED, 32'd1 + 32'(block_failed(status_b)) + 32'(block_failed(status_c)));
    read_check(STAT_ENC_BLOCKS, 32'd2);
    read_check(STAT_HALF_ITERS,
               32'(status_a.half_iters) + 32'(status_b.half_iters) + 32'(status_c.half_iters));
    read_check(
        STAT_CORRECTED,
        32'(status_a.corrected_bits) + 32'(status_b.corrected_bits) + 32'(status_c.corrected_bits));
    read_check(
        STAT_DEC_FRAMING,
        32'(status_a.framing_error) + 32'(status_b.framing_error) + 32'(status_c.framing_error));
    hinted_expected = 32'(status_a.hinted_count != 0) + 32'(status_b.hinted_count != 0) +
        32'(status_c.hinted_count != 0);
    read_check(STAT_HINTED, hinted_expected);
    @(negedge clk);
    sent_status = '0;
    sent_status.corrected_bits = '1;
    sent_status.half_iters = 4'd8;
    sent_status.success = 1'b1;
    sent_status.framing_error = 1'b1;
    @(negedge clk);
    status_pulse = 1'b1;
    repeat (32770) @(negedge clk);
    status_pulse = 1'b0;
    read_check(STAT_CORRECTED, 32'hffff_ffff);
    read_check(STAT_DEC_BLOCKS, 32'd32773);
    read_check(STAT_DEC_FAILED, 32'd1 + 32'(block_failed(status_b)) + 32'(block_failed(status_c)));
    read_check(STAT_DEC_FRAMING,
               32'd32770 + 32'(status_a.framing_error) +
               32'(status_b.framing_error) + 32'(status_c.framing_error));
    read_check(STAT_HALF_ITERS,
               32'd8 * 32'd32770 + 32'(status_a.half_iters) +
               32'(status_b.half_iters) + 32'(status_c.half_iters));
    read_check(STAT_HINTED, hinted_expected);

    // returned frames, counted at the edge after the one that ends the
    // cycle of return_done
    read_check(STAT_RETURNED, 32'd0);
    returned_in_setup = 1'b1;
    read_check(STAT_RETURNED, 32'd0);
    returned_in_setup = 1'b0;
    read_check(STAT_RETURNED, 32'd1);
    @(negedge clk);
    returned_pulse = 1'b1;
    @(negedge clk);
    returned_pulse = 1'b0;
    transfer_now(1'b0, STAT_RETURNED, 32'h0, data, error);
    check("pslverr of read of STAT_RETURNED", 32'(error), 32'd0);
    check("STAT_RETURNED read two cycles after return_done", data, 32'd2);
    for (int unsigned i = 0; i < 40; i++) begin
      @(negedge clk);
      returned_pulse = 1'b1;
      if (i % 4 == 0) @(negedge clk);
      @(negedge clk);
      returned_pulse = 1'b0;
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    read_check(STAT_RETURNED, 32'd52);
    read_check(STAT_DEC_BLOCKS, 32'd32773);
    read_check(STAT_ENC_BLOCKS, 32'd2);

    // STAT_HINTED counts blocks with a nonzero hinted count
    blocks_expected = 32'd32773;
    for (int unsigned i = 0; i < 7; i++) begin
      hint_status = random_status();
      case (i)
        0: hint_status.hinted_count = '0;
        1: hint_status.hinted_count = 17'd1;
        2: hint_status.hinted_count = 17'h1_0000;
        3: hint_status.hinted_count = '1;
        4: hint_status.hinted_count = '0;
        5: hint_status.hinted_count = 17'h0_0100;
        default: hint_status.hinted_count = 17'd2;
      endcase
      pulse_status(hint_status);
      blocks_expected++;
      if (hint_status.hinted_count != 0) hinted_expected++;
      read_check(STAT_HINTED, hinted_expected);
      read_check(STAT_DEC_BLOCKS, blocks_expected);
      for (int unsigned w = 0; w < 24; w++) begin
        read_check(LAST_STATUS0 + 12'(4 * w), record_word(hint_status, w));
      end
    end

    // each hint bit alone in the record
    for (int unsigned i = 0; i < 3; i++) begin
      hint_status = '0;
      case (i)
        0: hint_status.hint_framing = 1'b1;
        1: hint_status.hint_mismatch = 1'b1;
        default: hint_status.hinted_count = '1;
      endcase
      pulse_status(hint_status);
      blocks_expected++;
      if (i == 2) hinted_expected++;
      read_check(LAST_STATUS0, (i == 0) ? 32'h0100_0000 : (i == 1) ? 32'h0200_0000 : 32'h0);
      for (int unsigned w = 1; w < 24; w++) begin
        read_check(LAST_STATUS0 + 12'(4 * w), (i == 2 && w == 5) ? 32'h0001_ffff : 32'h0);
      end
      read_check(STAT_HINTED, hinted_expected);
    end

    // counted at the edge after the status beat, as STAT_DEC_BLOCKS
    hint_status = random_status();
    hint_status.hinted_count = 17'd5;
    sent_status = hint_status;
    sent_in_access = 1'b1;
    read_check(STAT_HINTED, hinted_expected);
    sent_in_access = 1'b0;
    transfer_now(1'b0, STAT_HINTED, 32'h0, data, error);
    check("STAT_HINTED read two cycles after status_sent", data, hinted_expected + 1);
    transfer_now(1'b0, STAT_DEC_BLOCKS, 32'h0, data, error);
    check("STAT_DEC_BLOCKS read four cycles after status_sent", data, blocks_expected + 1);
    blocks_expected++;
    hinted_expected++;
    hint_status = random_status();
    hint_status.hinted_count = '0;
    sent_status = hint_status;
    sent_in_access = 1'b1;
    read_check(STAT_DEC_BLOCKS, blocks_expected);
    sent_in_access = 1'b0;
    transfer_now(1'b0, STAT_DEC_BLOCKS, 32'h0, data, error);
    check("STAT_DEC_BLOCKS after a block without hinted positions", data, blocks_expected + 1);
    transfer_now(1'b0, STAT_HINTED, 32'h0, data, error);
    check("STAT_HINTED after a block without hinted positions", data, hinted_expected);
    blocks_expected++;

    // two records two cycles apart, each counted by its own hinted count
    for (int unsigned order = 0; order < 2; order++) begin
      hint_status = random_status();
      hint_next = random_status();
      hint_status.hinted_count = (order == 0) ? 17'd9 : '0;
      hint_next.hinted_count = (order == 0) ? '0 : 17'd9;
      @(negedge clk);
      sent_status = hint_status;
      @(negedge clk);
      status_pulse = 1'b1;
      @(negedge clk);
      status_pulse = 1'b0;
      sent_status  = hint_next;
      @(negedge clk);
      status_pulse = 1'b1;
      @(negedge clk);
      status_pulse = 1'b0;
      blocks_expected += 2;
      hinted_expected++;
      read_check(STAT_HINTED, hinted_expected);
      read_check(STAT_DEC_BLOCKS, blocks_expected);
      read_check(LAST_STATUS0, record_word(hint_next, 0));
      read_check(LAST_STATUS0 + 12'h14, record_word(hint_next, 5));
    end

    // STAT_DEC_FAILED and DEC_FAIL take a row-only block by its rows-valid flag
    read_value(STAT_DEC_FAILED, failed_expected);
    write_reg(IRQ_STATUS, 32'hf);
    write_reg(IRQ_ENABLE, IRQ_DEC_FAIL);
    for (int unsigned i = 0; i < 24; i++) begin
      fail_status = random_status();
      case (i)
        0: {fail_status.row_only, fail_status.rows_valid, fail_status.success} = 3'b110;
        1: {fail_status.row_only, fail_status.rows_valid, fail_status.success} = 3'b100;
        2: {fail_status.row_only, fail_status.rows_valid, fail_status.success} = 3'b001;
        3: {fail_status.row_only, fail_status.rows_valid, fail_status.success} = 3'b000;
        default: ;
      endcase
      if (i < 4)
        check($sformatf("failure rule agrees on case %0d", i), 32'(block_failed(fail_status)),
              32'(i % 2));
      pulse_status(fail_status);
      blocks_expected++;
      if (block_failed(fail_status)) failed_expected++;
      read_check(STAT_DEC_FAILED, failed_expected);
      read_check(STAT_DEC_BLOCKS, blocks_expected);
      read_check(IRQ_STATUS, IRQ_DEC_DONE | (block_failed(fail_status) ? IRQ_DEC_FAIL : 32'h0));
      check($sformatf("irq of block %0d", i), 32'(irq), 32'(block_failed(fail_status)));
      read_check(LAST_STATUS0, record_word(fail_status, 0));
      write_reg(IRQ_STATUS, 32'hf);
    end
    write_reg(IRQ_ENABLE, 32'h0);
    $display("checked failed blocks by the row-only rule");

    // reset in the middle of a transfer clears everything
    write_row_map(random_rows(0, vx_pkg::MAX_N));
    write_reg(DEC_DESC0, DEC0_VALID);
    write_reg(DEC_DESC1, 32'h1);
    write_reg(DEC_PUSH, 32'h0);
    write_reg(IRQ_ENABLE, 32'hf);
    write_reg(ENC_DESC1, 32'h2);
    write_reg(ENC_PUSH, 32'h0);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = DEC_DESC2;
    pwdata = 32'hdead_beef;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = STAT_DEC_BLOCKS;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (!done_seen);
    psel = 1'b0;
    penable = 1'b0;
    check("counter read in the first cycle after reset", done_rdata, 32'h0);
    read_check(DEC_DESC0, 32'h0);
    read_check(DEC_DESC2, 32'h0);
    read_check(ENC_DESC1, 32'h0);
    read_check(QUEUE_LEVEL, 32'h0);
    read_check(ERROR, 32'h0);
    read_check(IRQ_STATUS, 32'h0);
    read_check(IRQ_ENABLE, 32'h0);
    read_check(STAT_CORRECTED, 32'h0);
    read_check(STAT_ENABLE_HI, 32'h0);
    read_check(STAT_RETURNED, 32'h0);
    read_check(STAT_HINTED, 32'h0);
    for (int unsigned w = 0; w < 24; w++) read_check(LAST_STATUS0 + 12'(4 * w), 32'h0);
    for (int unsigned w = 0; w < 8; w++) read_check(DEC_ROW_MAP0 + 12'(4 * w), 32'h0);
    check("irq after reset", 32'(irq), 32'd0);

    // the map check after reset sees the cleared map
    staged_row_map = '0;
    write_reg(DEC_DESC1, 32'h1);
    write_reg(DEC_DESC2, DEC2_STAGED);
    write_reg(DEC_DESC3, DEC3_STAGED);
    write_reg(DEC_DESC4, DEC4_STAGED);
    push_right_after(DEC_DESC0, DEC0_ROW_ONLY, DEC0_ROW_ONLY, 32'h1, "row-only after reset");
    push_right_after(DEC_ROW_MAP0 + 12'h4, 32'h1, DEC0_ROW_ONLY, 32'h1,
                     "row 32 listed after reset");

    if (errors == 0 && checks != 0) begin
      $display("apb registers: %0d checks", checks);
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s %0d of %0d checks failed", test_name, errors, checks);
      $fatal(1);
    end
  end

endmodule
