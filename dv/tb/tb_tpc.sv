module tb_tpc;
  import vx_pkg::*;

  localparam int unsigned MAX_LLR = 32768;
  localparam int unsigned MAX_OUT = 8192;
  localparam int unsigned MAX_ENGINE = 32768;
  localparam int unsigned MAX_BLOCKS = 64;
  localparam int unsigned MAX_ENC = 4096;
  localparam int unsigned MAX_NOISE = 131072;
  localparam int unsigned PLAN_WORDS = 28;
  localparam int unsigned ENGINE_W = NUM_ENGINES * $bits(engine_out_t);
  localparam int unsigned DETAIL_ERRORS = 4;
  localparam logic [31:0] NONE = 32'hffff_ffff;
  localparam int unsigned CHANNEL_SCALE = 8;

  // plan words
  localparam int unsigned PLAN_NUM_LLR = 0;
  localparam int unsigned PLAN_NUM_DEC_BLOCKS = 1;
  localparam int unsigned PLAN_NUM_OUT = 2;
  localparam int unsigned PLAN_NUM_ENGINE = 3;
  localparam int unsigned PLAN_NUM_ENC_BLOCKS = 4;
  localparam int unsigned PLAN_NUM_ENC_IN = 5;
  localparam int unsigned PLAN_NUM_ENC_OUT = 6;
  localparam int unsigned PLAN_LOOP = 7;
  localparam int unsigned PLAN_RESET_BEAT = 8;
  localparam int unsigned PLAN_FIRST_AFTER_RESET = 9;
  localparam int unsigned PLAN_MEASURE_FIRST = 10;
  localparam int unsigned PLAN_MEASURE_COUNT = 11;
  localparam int unsigned PLAN_WATCHDOG = 12;
  localparam int unsigned PLAN_LLR_VALID = 13;
  localparam int unsigned PLAN_DEC_READY = 14;
  localparam int unsigned PLAN_ENC_VALID = 15;
  localparam int unsigned PLAN_ENC_READY = 16;
  localparam int unsigned PLAN_BLOCK_BUDGET = 17;
  localparam int unsigned PLAN_STATS = 18;
  localparam int unsigned PLAN_NUM_NOISE = 26;
  localparam int unsigned PLAN_IRQ_STATUS = 27;

  // llr beat kinds
  localparam int unsigned KIND_USER = 0;
  localparam int unsigned KIND_LAST = 1;
  localparam logic [7:0] KIND_RESET = 8'h10;

  // register map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CONFIG = 12'h004;
  localparam logic [11:0] ADDR_DEC_DESC0 = 12'h010;
  localparam logic [11:0] ADDR_DEC_PUSH = 12'h024;
  localparam logic [11:0] ADDR_ENC_DESC0 = 12'h030;
  localparam logic [11:0] ADDR_ENC_PUSH = 12'h038;
  localparam logic [11:0] ADDR_QUEUE_LEVEL = 12'h040;
  localparam logic [11:0] ADDR_ERROR = 12'h044;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h050;
  localparam logic [11:0] ADDR_STAT = 12'h060;
  localparam logic [11:0] ADDR_LAST_STATUS = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h5658_0100;
  localparam logic [31:0] CONFIG_VALUE = 32'h0000_0410;
  localparam int unsigned STAT_COUNT = 8;
  localparam int unsigned LAST_STATUS_WORDS = 2 * STATUS_BEATS;

  logic clk;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic s_llr_tvalid;
  logic s_llr_tready;
  logic [AXIS_IN_W-1:0] s_llr_tdata;
  logic s_llr_tuser;
  logic s_llr_tlast;

  logic m_dec_tvalid;
  logic m_dec_tready;
  logic [AXIS_OUT_W-1:0] m_dec_tdata;
  logic [OUT_USER_W-1:0] m_dec_tuser;
  logic m_dec_tlast;

  logic s_enc_tvalid;
  logic s_enc_tready;
  logic [AXIS_OUT_W-1:0] s_enc_tdata;
  logic s_enc_tuser;
  logic s_enc_tlast;

  logic m_enc_tvalid;
  logic m_enc_tready;
  logic [AXIS_OUT_W-1:0] m_enc_tdata;
  logic m_enc_tuser;
  logic m_enc_tlast;

  vx_tpc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .s_llr_tvalid(s_llr_tvalid),
      .s_llr_tready(s_llr_tready),
      .s_llr_tdata(s_llr_tdata),
      .s_llr_tuser(s_llr_tuser),
      .s_llr_tlast(s_llr_tlast),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready),
      .m_dec_tdata(m_dec_tdata),
      .m_dec_tuser(m_dec_tuser),
      .m_dec_tlast(m_dec_tlast),
      .s_enc_tvalid(s_enc_tvalid),
      .s_enc_tready(s_enc_tready),
      .s_enc_tdata(s_enc_tdata),
      .s_enc_tuser(s_enc_tuser),
      .s_enc_tlast(s_enc_tlast),
      .m_enc_tvalid(m_enc_tvalid),
      .m_enc_tready(m_enc_tready),
      .m_enc_tdata(m_enc_tdata),
      .m_enc_tuser(m_enc_tuser),
      .m_enc_tlast(m_enc_tlast)
  );

  // vectors
  logic [31:0] plan[PLAN_WORDS];
  logic [135:0] llr_in[MAX_LLR];
  logic [159:0] dec_desc[MAX_BLOCKS];
  logic [127:0] dec_block[MAX_BLOCKS];
  logic [67:0] dec_out[MAX_OUT];
  logic [ENGINE_W-1:0] engine_expect[MAX_ENGINE];
  logic [63:0] enc_desc[MAX_BLOCKS];
  logic [67:0] enc_in[MAX_ENC];
  logic [67:0] enc_out[MAX_ENC];
  logic [7:0] noise[MAX_NOISE];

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
  logic loop_mode;
  int unsigned reset_beat;
  int unsigned first_after_reset;
  int unsigned watchdog_cycles;
  int unsigned max_errors;

  function automatic int unsigned out_start(int unsigned block);
    return int'(dec_block[block][31:0]);
  endfunction

  function automatic int unsigned out_count(int unsigned block);
    return int'(dec_block[block][63:32]);
  endfunction

  function automatic int unsigned engine_start(int unsigned block);
    return int'(dec_block[block][95:64]);
  endfunction

  function automatic int unsigned engine_count(int unsigned block);
    return int'(dec_block[block][127:96]);
  endfunction

  function automatic int unsigned engine_block(int unsigned entry);
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (entry < engine_start(b) + engine_count(b)) return b;
    end
    return num_dec_blocks;
  endfunction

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
  int unsigned assert_errors;
  logic reset_request;
  logic reset_taken;
  logic source_cut;
  int unsigned release_edges;
  logic ports_closed;

  int unsigned llr_pointer;
  int unsigned llr_available;
  logic llr_drop_tail;
  int unsigned reset_marker;
  int unsigned llr_valid_percent;
  int unsigned dec_ready_percent;
  int unsigned enc_valid_percent;
  int unsigned enc_ready_percent;

  int unsigned out_pointer;
  int unsigned out_block;
  int unsigned dec_blocks_done;
  int unsigned first_beat_cycle[MAX_BLOCKS];
  int unsigned engine_pointer;

  int unsigned enc_in_pointer;
  int unsigned enc_out_pointer;
  int unsigned enc_blocks_done;
  int unsigned noise_pointer;

  int unsigned dec_pushed;
  int unsigned enc_pushed;
  int unsigned status_checked;
  logic finished;

  int unsigned stream_errors[4];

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
    assert_errors = 0;
    reset_request = 1'b0;
    reset_taken = 1'b0;
    source_cut = 1'b0;
    release_edges = 0;
    llr_pointer = 0;
    llr_available = 0;
    llr_drop_tail = 1'b0;
    reset_marker = 0;
    out_pointer = 0;
    out_block = 0;
    dec_blocks_done = 0;
    engine_pointer = 0;
    enc_in_pointer = 0;
    enc_out_pointer = 0;
    enc_blocks_done = 0;
    noise_pointer = 0;
    dec_pushed = 0;
    enc_pushed = 0;
    status_checked = 0;
    finished = 1'b0;
    for (int unsigned b = 0; b < MAX_BLOCKS; b++) first_beat_cycle[b] = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    s_llr_tvalid = 1'b0;
    m_dec_tready = 1'b0;
    s_enc_tvalid = 1'b0;
    m_enc_tready = 1'b0;
  end

  task automatic fail_now(string reason);
    $display("TEST FAILED %s %s", test_name, reason);
    $fatal(1);
  endtask

  // vector files
  initial begin
    if (!$value$plusargs("case=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("vectors=%s", vector_folder)) vector_folder = "build/vectors/top";
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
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
    reset_beat = plan[PLAN_RESET_BEAT];
    first_after_reset = plan[PLAN_FIRST_AFTER_RESET];
    watchdog_cycles = plan[PLAN_WATCHDOG];
    llr_valid_percent = plan[PLAN_LLR_VALID];
    dec_ready_percent = plan[PLAN_DEC_READY];
    enc_valid_percent = plan[PLAN_ENC_VALID];
    enc_ready_percent = plan[PLAN_ENC_READY];
    if (num_llr > MAX_LLR || num_dec_blocks > MAX_BLOCKS || num_out > MAX_OUT ||
        num_engine > MAX_ENGINE || num_enc_blocks > MAX_BLOCKS || num_enc_in > MAX_ENC ||
        num_enc_out > MAX_ENC || plan[PLAN_NUM_NOISE] > MAX_NOISE) begin
      fail_now("vectors exceed the testbench arrays");
    end
    if (num_dec_blocks == 0 && num_enc_blocks == 0) fail_now("vectors hold no block");
    $readmemh({case_folder, "/llr_in.hex"}, llr_in);
    $readmemh({case_folder, "/dec_desc.hex"}, dec_desc);
    $readmemh({case_folder, "/dec_block.hex"}, dec_block);
    $readmemh({case_folder, "/dec_out.hex"}, dec_out);
    $readmemh({case_folder, "/engine.hex"}, engine_expect);
    $readmemh({case_folder, "/enc_desc.hex"}, enc_desc);
    $readmemh({case_folder, "/enc_in.hex"}, enc_in);
    $readmemh({case_folder, "/enc_out.hex"}, enc_out);
    $readmemh({case_folder, "/noise.hex"}, noise);
    if (num_dec_blocks != 0 && $isunknown(dec_block[num_dec_blocks-1])) begin
      fail_now("decoder block table incomplete");
    end
    if (num_out != 0 && $isunknown(dec_out[num_out-1]))
      fail_now("decoded output vectors incomplete");
    if (num_engine != 0 && $isunknown(engine_expect[num_engine-1]))
      fail_now("engine vectors incomplete");
    if (num_enc_out != 0 && $isunknown(enc_out[num_enc_out-1]))
      fail_now("encoder vectors incomplete");
    reset_marker = num_llr;
    for (int unsigned i = 0; i < num_llr; i++) begin
      if (llr_in[i][135:128] == KIND_RESET) begin
        reset_marker = i;
        break;
      end
    end
    llr_available = loop_mode ? 0 : num_llr;
    $display("%s: %0d decoder blocks, %0d output beats, %0d engine beats, %0d encoder blocks",
             test_name, num_dec_blocks, num_out, num_engine, num_enc_blocks);
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ports closed in reset and for two edges after its release
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 2) release_edges <= release_edges + 1;
  end

  assign ports_closed = !rst_n || release_edges < 2;

  // apb driver
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    int unsigned waited;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 1000);
    if (!pready) fail_now($sformatf("pready missing for address %h", address));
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
    if (error !== 1'b0) begin
      $display("error: pslverr on write of %h to %h", data, address);
      apb_errors++;
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, '0, data, error);
    if (error !== 1'b0) begin
      $display("error: pslverr on read of %h", address);
      apb_errors++;
    end
  endtask

  task automatic apb_check(input logic [11:0] address, input logic [31:0] expected,
                           input string what);
    logic [31:0] data;
    apb_read(address, data);
    apb_checks++;
    if (data !== expected) begin
      $display("error: %s (%h) read %h, expected %h", what, address, data, expected);
      apb_errors++;
    end
  endtask

  task automatic push_decoder(int unsigned block);
    for (int unsigned w = 0; w < 5; w++) begin
      apb_write(ADDR_DEC_DESC0 + 12'(4 * w), dec_desc[block][32*w+:32]);
    end
    apb_write(ADDR_DEC_PUSH, '0);
  endtask

  task automatic push_encoder(int unsigned block);
    apb_write(ADDR_ENC_DESC0, enc_desc[block][31:0]);
    apb_write(ADDR_ENC_DESC0 + 12'h4, enc_desc[block][63:32]);
    apb_write(ADDR_ENC_PUSH, '0);
  endtask

  // last status record against the status beats of the block sent last
  task automatic check_last_status();
    logic [31:0] data;
    int unsigned done;
    int unsigned block;
    int unsigned first;
    logic [63:0] beat;
    apb_read(ADDR_LAST_STATUS, data);
    done  = dec_blocks_done;
    block = (reset_taken ? first_after_reset : 0) + done - 1;
    first = out_start(block) + out_count(block) - STATUS_BEATS;
    for (int unsigned w = 0; w < LAST_STATUS_WORDS; w++) begin
      if (w != 0) apb_read(ADDR_LAST_STATUS + 12'(4 * w), data);
      beat = dec_out[first+w/2][63:0];
      apb_checks++;
      if (data !== beat[32*(w%2)+:32]) begin
        $display("error: LAST_STATUS%0d of tag %h read %h, expected %h", w, dec_desc[block][63:48],
                 data, beat[32*(w%2)+:32]);
        apb_errors++;
      end
    end
    status_checked = done;
  endtask

  task automatic apply_reset();
    psel  <= 1'b0;
    rst_n <= 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    status_checked = 0;
    apb_check(ADDR_ID, ID_VALUE, "ID in the first cycle after reset");
  endtask

  task automatic final_checks();
    int unsigned expected_stats[STAT_COUNT];
    string names[STAT_COUNT];
    names = '{
        "STAT_DEC_BLOCKS",
        "STAT_DEC_FAILED",
        "STAT_ENC_BLOCKS",
        "STAT_HALF_ITERS",
        "STAT_CORRECTED",
        "STAT_DEC_FRAMING",
        "STAT_ENABLE_LO",
        "STAT_ENABLE_HI"
    };
    for (int unsigned i = 0; i < STAT_COUNT; i++) begin
      apb_check(ADDR_STAT + 12'(4 * i), plan[PLAN_STATS+i], names[i]);
    end
    apb_check(ADDR_ERROR, '0, "ERROR");
    apb_check(ADDR_IRQ_STATUS, plan[PLAN_IRQ_STATUS], "IRQ_STATUS");
    apb_check(ADDR_QUEUE_LEVEL, '0, "QUEUE_LEVEL");
  endtask

  initial begin
    logic [31:0] level;
    int unsigned dec_limit;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    apb_check(ADDR_ID, ID_VALUE, "ID in the first cycle after reset");
    apb_check(ADDR_CONFIG, CONFIG_VALUE, "CONFIG");
    forever begin
      dec_limit = (reset_beat != NONE && !reset_taken) ? first_after_reset : num_dec_blocks;
      if (reset_request && !reset_taken) begin
        apply_reset();
      end else if (status_checked < dec_blocks_done) begin
        check_last_status();
      end else if (dec_pushed < dec_limit || enc_pushed < num_enc_blocks) begin
        apb_read(ADDR_QUEUE_LEVEL, level);
        if (dec_pushed < dec_limit && 32'(level[2:0]) < QUEUE_DEPTH) begin
          push_decoder(dec_pushed);
          dec_pushed++;
        end
        if (enc_pushed < num_enc_blocks && 32'(level[10:8]) < QUEUE_DEPTH) begin
          push_encoder(enc_pushed);
          enc_pushed++;
        end
      end else if (out_pointer == num_out && enc_out_pointer == num_enc_out &&
                   engine_pointer == num_engine && status_checked == dec_blocks_done) begin
        psel <= 1'b0;
        repeat (100) @(posedge clk);
        final_checks();
        finished = 1'b1;
        break;
      end else begin
        psel <= 1'b0;
        @(posedge clk);
      end
    end
  end

  // llr source, fed from the vectors or from the read channel model
  logic [135:0] llr_beat;
  assign llr_beat = llr_in[llr_pointer];

  always @(posedge clk) begin
    if (!rst_n && !reset_request) begin
      s_llr_tvalid <= llr_pointer < llr_available && llr_beat[135:128] != KIND_RESET;
    end else if (!rst_n) begin
      if (!llr_drop_tail) begin
        // keep the tail of a cut block on offer through the reset
        source_cut <= !llr_beat[128+KIND_USER] && llr_pointer > 0 && llr_pointer < reset_marker;
        llr_drop_tail <= 1'b1;
        if (!llr_beat[128+KIND_USER] && llr_pointer < reset_marker) begin
          s_llr_tvalid <= 1'b1;
        end else begin
          s_llr_tvalid <= 1'b0;
          llr_pointer  <= reset_marker + 1;
        end
      end
    end else begin
      if (!(s_llr_tvalid && !s_llr_tready)) begin
        int unsigned next;
        next = (s_llr_tvalid && s_llr_tready) ? llr_pointer + 1 : llr_pointer;
        if (llr_drop_tail && next < reset_marker && llr_in[next][128+KIND_USER]) begin
          next = reset_marker + 1;
        end
        if (llr_drop_tail && next == reset_marker) next = reset_marker + 1;
        llr_pointer <= next;
        if (next < llr_available && llr_in[next][135:128] != KIND_RESET) begin
          s_llr_tvalid <= $urandom_range(99) < llr_valid_percent;
        end else begin
          s_llr_tvalid <= 1'b0;
        end
      end
    end
  end

  assign s_llr_tdata = llr_beat[127:0];
  assign s_llr_tuser = llr_beat[128+KIND_USER];
  assign s_llr_tlast = llr_beat[128+KIND_LAST];

  // decoded output sink
  always @(posedge clk) begin
    if (!rst_n) begin
      m_dec_tready <= 1'b0;
      if (reset_request) begin
        reset_taken <= 1'b1;
        out_pointer <= out_start(first_after_reset);
        out_block <= first_after_reset;
        dec_blocks_done <= 0;
      end
    end else begin
      m_dec_tready <= !(reset_request && !reset_taken) && ($urandom_range(99) < dec_ready_percent);
      if (m_dec_tvalid && m_dec_tready) begin
        out_checks <= out_checks + 1;
        if (out_pointer >= num_out) begin
          $display("error: decoded beat %h user %b last %b after the last expected beat",
                   m_dec_tdata, m_dec_tuser, m_dec_tlast);
          out_errors <= out_errors + 1;
        end else if (m_dec_tdata !== dec_out[out_pointer][63:0] ||
                     {m_dec_tlast, m_dec_tuser} !== dec_out[out_pointer][66:64]) begin
          $display(
              "error: tag %h decoded beat %0d: data %h user %b last %b, expected %h user %b last %b",
              dec_desc[out_block][63:48], out_pointer - out_start(out_block), m_dec_tdata,
              m_dec_tuser, m_dec_tlast, dec_out[out_pointer][63:0], dec_out[out_pointer][65:64],
              dec_out[out_pointer][66]);
          out_errors <= out_errors + 1;
        end
        if (m_dec_tuser[0] && out_block < MAX_BLOCKS) first_beat_cycle[out_block] <= cycle;
        if (m_dec_tlast) begin
          dec_blocks_done <= dec_blocks_done + 1;
          out_block <= out_block + 1;
        end
        if (out_pointer == reset_beat && !reset_taken) reset_request <= 1'b1;
        out_pointer <= out_pointer + 1;
      end
    end
  end

  // engine outputs in schedule order
  always @(posedge clk) begin
    if (!rst_n && reset_request) engine_pointer <= engine_start(first_after_reset);
    if (rst_n && u_dut.engine_out_valid != '0) begin
      engine_checks <= engine_checks + 1;
      if (u_dut.engine_out_valid != '1) begin
        $display("error: engine_out_valid %b is not the same for every engine",
                 u_dut.engine_out_valid);
        engine_errors <= engine_errors + 1;
      end
      if (engine_pointer >= num_engine) begin
        $display("error: engine output beat after the last expected one");
        engine_errors <= engine_errors + 1;
      end else if (u_dut.engine_out !== engine_expect[engine_pointer]) begin
        int unsigned block;
        block = engine_block(engine_pointer);
        $display("error: tag %h engine beat %0d of %0d differs", dec_desc[block][63:48],
                 engine_pointer - engine_start(block), engine_count(block));
        for (int unsigned e = 0; e < NUM_ENGINES && engine_errors < DETAIL_ERRORS; e++) begin
          if (u_dut.engine_out[e] !== engine_expect[engine_pointer][56*e+:56]) begin
            $display("  engine %0d: decision %b ext %h, expected decision %b ext %h", e,
                     u_dut.engine_out[e].decision, u_dut.engine_out[e].ext,
                     engine_expect[engine_pointer][56*e+48+:8],
                     engine_expect[engine_pointer][56*e+:48]);
          end
        end
        engine_errors <= engine_errors + 1;
      end
      engine_pointer <= engine_pointer + 1;
    end
  end

  // encoder source
  logic [67:0] enc_beat;
  assign enc_beat = enc_in[enc_in_pointer];
  assign s_enc_tdata = enc_beat[63:0];
  assign s_enc_tuser = enc_beat[64];
  assign s_enc_tlast = enc_beat[65];

  always @(posedge clk) begin
    if (rst_n && !(s_enc_tvalid && !s_enc_tready)) begin
      int unsigned next;
      next = (s_enc_tvalid && s_enc_tready) ? enc_in_pointer + 1 : enc_in_pointer;
      enc_in_pointer <= next;
      s_enc_tvalid   <= next < num_enc_in && ($urandom_range(99) < enc_valid_percent);
    end
  end

  // encoder sink and read channel model
  function automatic logic [6:0] channel_value(logic bit_value, logic [7:0] sample);
    int value;
    value = (bit_value ? -int'(CHANNEL_SCALE) : int'(CHANNEL_SCALE)) + int'($signed(sample));
    if (value > LLR_MAX) value = LLR_MAX;
    if (value < -LLR_MAX) value = -LLR_MAX;
    return 7'(value);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_enc_tready <= 1'b0;
    end else begin
      m_enc_tready <= $urandom_range(99) < enc_ready_percent;
      if (m_enc_tvalid && m_enc_tready) begin
        enc_checks <= enc_checks + 1;
        if (enc_out_pointer >= num_enc_out) begin
          $display("error: encoder beat %h after the last expected beat", m_enc_tdata);
          enc_errors <= enc_errors + 1;
        end else if (m_enc_tdata !== enc_out[enc_out_pointer][63:0] ||
                     {m_enc_tlast, m_enc_tuser} !== enc_out[enc_out_pointer][65:64]) begin
          $display("error: encoder beat %0d: data %h user %b last %b, expected %h user %b last %b",
                   enc_out_pointer, m_enc_tdata, m_enc_tuser, m_enc_tlast,
                   enc_out[enc_out_pointer][63:0], enc_out[enc_out_pointer][64],
                   enc_out[enc_out_pointer][65]);
          enc_errors <= enc_errors + 1;
        end
        if (m_enc_tlast) enc_blocks_done <= enc_blocks_done + 1;
        enc_out_pointer <= enc_out_pointer + 1;
        if (loop_mode) begin
          for (int unsigned quarter = 0; quarter < 4; quarter++) begin
            logic [135:0] beat;
            beat = '0;
            for (int unsigned lane = 0; lane < 16; lane++) begin
              int unsigned position;
              position = 16 * quarter + lane;
              beat[8*lane+:8] = {
                1'b0, channel_value(m_enc_tdata[position], noise[noise_pointer+position])
              };
            end
            beat[128+KIND_USER] = m_enc_tuser && quarter == 0;
            beat[128+KIND_LAST] = m_enc_tlast && quarter == 3;
            llr_in[llr_available+quarter] = beat;
          end
          llr_available <= llr_available + 4;
          noise_pointer <= noise_pointer + AXIS_OUT_W;
        end
      end
    end
  end

  // protocol checks at the ports
  tb_axis_check #(
      .DATA_W(AXIS_IN_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b0),
      .NAME("s_llr")
  ) u_llr_check (
      .clk(clk),
      .rst_n(rst_n),
      .closed(ports_closed),
      .tvalid(s_llr_tvalid),
      .tready(s_llr_tready),
      .tdata(s_llr_tdata),
      .tuser(s_llr_tuser),
      .tlast(s_llr_tlast),
      .errors(stream_errors[0])
  );

  tb_axis_check #(
      .DATA_W(AXIS_OUT_W),
      .USER_W(OUT_USER_W),
      .DUT_DRIVES_VALID(1'b1),
      .NAME("m_dec")
  ) u_dec_check (
      .clk(clk),
      .rst_n(rst_n),
      .closed(ports_closed),
      .tvalid(m_dec_tvalid),
      .tready(m_dec_tready),
      .tdata(m_dec_tdata),
      .tuser(m_dec_tuser),
      .tlast(m_dec_tlast),
      .errors(stream_errors[1])
  );

  tb_axis_check #(
      .DATA_W(AXIS_OUT_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b0),
      .NAME("s_enc")
  ) u_enc_in_check (
      .clk(clk),
      .rst_n(rst_n),
      .closed(ports_closed),
      .tvalid(s_enc_tvalid),
      .tready(s_enc_tready),
      .tdata(s_enc_tdata),
      .tuser(s_enc_tuser),
      .tlast(s_enc_tlast),
      .errors(stream_errors[2])
  );

  tb_axis_check #(
      .DATA_W(AXIS_OUT_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b1),
      .NAME("m_enc")
  ) u_enc_out_check (
      .clk(clk),
      .rst_n(rst_n),
      .closed(ports_closed),
      .tvalid(m_enc_tvalid),
      .tready(m_enc_tready),
      .tdata(m_enc_tdata),
      .tuser(m_enc_tuser),
      .tlast(m_enc_tlast),
      .errors(stream_errors[3])
  );

  property apb_closed;
    @(posedge clk) ports_closed |-> !pready;
  endproperty

  property apb_known_read;
    @(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
        {prdata, pslverr}
    );
  endproperty

  property irq_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        irq
    );
  endproperty

  property engine_valid_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        u_dut.engine_out_valid
    );
  endproperty

  assert property (apb_closed)
  else begin
    $display("error: pready high while the port must be closed");
    assert_errors++;
  end

  assert property (apb_known_read)
  else begin
    $display("error: prdata or pslverr unknown");
    assert_errors++;
  end

  assert property (irq_known)
  else begin
    $display("error: irq unknown");
    assert_errors++;
  end

  assert property (engine_valid_known)
  else begin
    $display("error: engine_out_valid unknown");
    assert_errors++;
  end

  // cycles between the first data beats of the measured blocks
  function automatic logic throughput_met();
    int unsigned first;
    int unsigned count;
    int unsigned average;
    int unsigned longest;
    first = plan[PLAN_MEASURE_FIRST];
    count = plan[PLAN_MEASURE_COUNT];
    if (out_block < first + count) begin
      $display("throughput: only %0d of %0d blocks left, no figure", out_block, first + count);
      return 1'b0;
    end
    average = (first_beat_cycle[first+count-1] - first_beat_cycle[first]) / (count - 1);
    longest = 0;
    for (int unsigned b = first + 1; b < first + count; b++) begin
      if (first_beat_cycle[b] - first_beat_cycle[b-1] > longest) begin
        longest = first_beat_cycle[b] - first_beat_cycle[b-1];
      end
    end
    $display("throughput: %0d cycles per block over blocks %0d to %0d, longest %0d, target %0d",
             average, first, first + count - 1, longest, plan[PLAN_BLOCK_BUDGET]);
    return average <= plan[PLAN_BLOCK_BUDGET];
  endfunction

  // end of test and watchdog
  always @(posedge clk) begin
    int unsigned all_errors;
    int unsigned all_checks;
    all_errors = apb_errors + out_errors + engine_errors + enc_errors + assert_errors +
        stream_errors[0] + stream_errors[1] + stream_errors[2] + stream_errors[3];
    all_checks = apb_checks + out_checks + engine_checks + enc_checks;
    if (all_errors > max_errors) fail_now($sformatf("%0d errors, stopped early", all_errors));
    if (cycle > watchdog_cycles) begin
      if (plan[PLAN_MEASURE_FIRST] != NONE) void'(throughput_met());
      fail_now($sformatf(
               "watchdog at cycle %0d: %0d of %0d decoded beats, %0d of %0d engine beats, %0d of %0d encoder beats",
               cycle,
               out_pointer,
               num_out,
               engine_pointer,
               num_engine,
               enc_out_pointer,
               num_enc_out
               ));
    end
    if (finished) begin
      if (plan[PLAN_MEASURE_FIRST] != NONE) begin
        all_checks++;
        if (!throughput_met()) begin
          $display("error: throughput target missed");
          all_errors++;
        end
      end
      if (reset_beat != NONE && !source_cut) begin
        $display("error: the reset did not cut an input block, so the reset case was not reached");
        all_errors++;
      end
      $display("%s: %0d checks, %0d decoded beats, %0d engine beats, %0d encoder beats", test_name,
               all_checks, out_pointer, engine_pointer, enc_out_pointer);
      if (all_errors == 0 && all_checks != 0) begin
        $display("TEST PASSED %s", test_name);
        $finish;
      end else begin
        fail_now($sformatf("%0d errors", all_errors));
      end
    end
  end

endmodule
