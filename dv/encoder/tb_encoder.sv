module tb_encoder;

  localparam int unsigned MAX_ENTRIES = 65536;
  localparam int unsigned MAX_BLOCKS = 256;
  localparam int unsigned WATCHDOG_CYCLES = 1500000;
  localparam int unsigned BLOCK_BUDGET = 7587;

  localparam logic [7:0] KIND_DESC = 8'h01;
  localparam logic [7:0] KIND_BLOCK = 8'h40;
  localparam logic [7:0] KIND_MEASURE = 8'h50;
  localparam logic [7:0] KIND_RESET = 8'h60;
  localparam logic [7:0] KIND_END = 8'hff;

  logic clk;
  logic rst_n;
  logic s_enc_tvalid;
  logic s_enc_tready;
  logic [63:0] s_enc_tdata;
  logic s_enc_tuser;
  logic s_enc_tlast;
  logic m_enc_tvalid;
  logic m_enc_tready;
  logic [63:0] m_enc_tdata;
  logic m_enc_tuser;
  logic m_enc_tlast;
  logic desc_valid;
  vx_pkg::enc_desc_t desc;
  logic desc_pop;
  logic block_sent;
  logic framing_error;
  vx_pkg::tag_t framing_tag;

  vx_product_encoder dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_enc_tvalid(s_enc_tvalid),
      .s_enc_tready(s_enc_tready),
      .s_enc_tdata(s_enc_tdata),
      .s_enc_tuser(s_enc_tuser),
      .s_enc_tlast(s_enc_tlast),
      .m_enc_tvalid(m_enc_tvalid),
      .m_enc_tready(m_enc_tready),
      .m_enc_tdata(m_enc_tdata),
      .m_enc_tuser(m_enc_tuser),
      .m_enc_tlast(m_enc_tlast),
      .desc_valid(desc_valid),
      .desc(desc),
      .desc_pop(desc_pop),
      .block_sent(block_sent),
      .framing_error(framing_error),
      .framing_tag(framing_tag)
  );

  // vectors
  logic [71:0] vectors[MAX_ENTRIES];
  vx_pkg::enc_desc_t desc_list[MAX_BLOCKS];
  logic desc_framing[MAX_BLOCKS];
  logic [63:0] input_data[MAX_ENTRIES];
  logic [7:0] input_kind[MAX_ENTRIES];
  logic [63:0] expect_data[MAX_ENTRIES];
  logic [1:0] expect_flags[MAX_ENTRIES];
  int unsigned expect_block[MAX_ENTRIES];
  int unsigned num_descs;
  int unsigned num_inputs;
  int unsigned num_expects;
  int unsigned measure_first;
  int unsigned measure_count;

  string test_name;
  string vector_path;
  int unsigned valid_percent;
  int unsigned ready_percent;
  bit eager_descriptors;
  bit descriptor_stalls;

  initial begin
    int unsigned block;
    if (!$value$plusargs("test=%s", test_name)) test_name = "encoder";
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      vector_path = "dv/tests/cases/encoder_blocks.hex";
    end
    if (!$value$plusargs("valid_percent=%d", valid_percent)) valid_percent = 70;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 70;
    eager_descriptors = $test$plusargs("eager_descriptors");
    descriptor_stalls = $test$plusargs("descriptor_stalls");
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) vectors[i] = '1;
    $readmemh(vector_path, vectors);
    num_descs = 0;
    num_inputs = 0;
    num_expects = 0;
    block = 0;
    measure_first = 0;
    measure_count = 0;
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      logic [ 7:0] kind;
      logic [63:0] data;
      kind = vectors[i][71:64];
      data = vectors[i][63:0];
      if (kind == KIND_END) break;
      if (kind == KIND_DESC) begin
        desc_list[num_descs] = '{
            depth_en: data[42:41] != 2'd0,
            depth_code: vx_pkg::code_e'(data[42:41] - 2'd1),
            depth_short: data[57:53],
            offset_planes: data[63:61],
            stride_planes: data[60:58],
            col_short: data[52:48],
            row_short: data[47:43],
            tag: data[39:24],
            offset: data[23:16],
            stride: data[15:8],
            col_code: vx_pkg::code_e'(data[3:2]),
            row_code: vx_pkg::code_e'(data[1:0])
        };
        desc_framing[num_descs] = data[40];
        num_descs++;
      end else if (kind == KIND_MEASURE) begin
        measure_first = int'(data[15:0]);
        measure_count = int'(data[31:16]);
      end else if (kind == KIND_BLOCK) begin
        block = int'(data[31:0]);
      end else if (kind[7:4] == 4'h3) begin
        expect_data[num_expects]  = data;
        expect_flags[num_expects] = kind[1:0];
        expect_block[num_expects] = block;
        num_expects++;
      end else begin
        input_data[num_inputs] = data;
        input_kind[num_inputs] = kind;
        num_inputs++;
      end
    end
    if (num_descs == 0 || num_expects == 0 || num_inputs == 0) begin
      $display("TEST FAILED %s no vectors read from %s", test_name, vector_path);
      $fatal(1);
    end
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // reset sequence, also replayed at a reset marker
  int unsigned cycle;
  int unsigned reset_cycles;
  int unsigned quiet_cycles;
  int unsigned errors;
  int unsigned checks;

  // an edge on rst_n, so that a random start state is reset at once
  initial begin
    rst_n = 1'b1;
    reset_cycles = 3;
    #1 rst_n = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (reset_cycles != 0) begin
      reset_cycles <= reset_cycles - 1;
      if (reset_cycles == 1) rst_n <= 1'b1;
    end
  end

  // descriptor queue, refilled at random times
  int unsigned desc_pointer;
  int unsigned desc_released;
  int unsigned framing_pointer;

  assign desc_valid = rst_n && (desc_pointer < desc_released);
  assign desc = desc_list[desc_pointer];

  // input source
  int unsigned input_pointer;
  logic reset_pending;

  assign s_enc_tdata = input_data[input_pointer];
  assign s_enc_tuser = input_kind[input_pointer][0];
  assign s_enc_tlast = input_kind[input_pointer][1];

  // output sink
  int unsigned expect_pointer;
  bit reset_issued;
  int unsigned blocks_sent;
  int unsigned blocks_checked;
  int unsigned blocks_3d_checked;
  int unsigned last_cycle[MAX_BLOCKS];

  // scripted descriptor pushes
  // Descriptors take turns at three timings: pushed while the source has
  // offered a beat for a while with the queue empty, pushed in the middle of
  // a pause of the source, and pushed ahead so that blocks follow back to
  // back.
  int unsigned stall_cycles;
  int unsigned pause_left;
  int unsigned late_pushes;
  int unsigned paused_pushes;
  int unsigned early_pushes;
  int unsigned back_to_back;
  int unsigned last_accept_cycle;
  logic last_accept_tlast;
  logic pause_start;

  assign pause_start = descriptor_stalls && desc_released < num_descs && desc_released % 3 == 1
      && desc_pointer == desc_released && pause_left == 0 && (!s_enc_tvalid || s_enc_tready);

  function automatic int unsigned first_expect_from(int unsigned block);
    int unsigned pointer;
    pointer = 0;
    while (pointer < num_expects && expect_block[pointer] < block) pointer++;
    return pointer;
  endfunction

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
    desc_pointer = 0;
    desc_released = 2;
    framing_pointer = 0;
    input_pointer = 0;
    reset_pending = 1'b0;
    quiet_cycles = 0;
    expect_pointer = 0;
    blocks_sent = 0;
    blocks_checked = 0;
    blocks_3d_checked = 0;
    s_enc_tvalid = 1'b0;
    m_enc_tready = 1'b0;
    stall_cycles = 0;
    pause_left = 0;
    late_pushes = 0;
    paused_pushes = 0;
    early_pushes = 0;
    back_to_back = 0;
    last_accept_cycle = 0;
    last_accept_tlast = 1'b0;
  end

  always @(posedge clk) begin
    // ports stay closed in reset
    if (!rst_n && (s_enc_tready || m_enc_tvalid)) begin
      $display("TEST FAILED %s port open in reset at cycle %0d", test_name, cycle);
      errors <= errors + 1;
    end

    if (rst_n && reset_cycles == 0) begin
      // descriptors
      if (desc_pop) begin
        if (!desc_valid) begin
          $display("TEST FAILED %s descriptor taken while none was offered", test_name);
          errors <= errors + 1;
        end
        desc_pointer <= desc_pointer + 1;
      end
      if (descriptor_stalls) begin
        stall_cycles <= (s_enc_tvalid && !s_enc_tready) ? stall_cycles + 1 : 0;
        if (pause_left != 0) pause_left <= pause_left - 1;
        if (desc_released < num_descs) begin
          case (desc_released % 3)
            0: begin
              if (desc_pointer == desc_released && stall_cycles >= 4 + desc_released % 5) begin
                desc_released <= desc_released + 1;
                late_pushes   <= late_pushes + 1;
              end
            end
            1: begin
              if (pause_start) begin
                pause_left <= 6;
              end else if (pause_left == 3) begin
                desc_released <= desc_released + 1;
                paused_pushes <= paused_pushes + 1;
              end
            end
            default: begin
              if (desc_released < desc_pointer + 2) begin
                desc_released <= desc_released + 1;
                early_pushes  <= early_pushes + 1;
              end
            end
          endcase
        end
        if (desc_pop && s_enc_tvalid && s_enc_tready && last_accept_tlast &&
            last_accept_cycle + 1 == cycle) begin
          back_to_back <= back_to_back + 1;
        end
      end else if (desc_released < num_descs && desc_released < desc_pointer + 4 &&
                   (eager_descriptors || $urandom_range(
              19
          ) == 0)) begin
        desc_released <= desc_released + 1;
      end

      reset_issued = 1'b0;

      // framing reports
      if (framing_error) begin
        while (framing_pointer < num_descs && !desc_framing[framing_pointer]) framing_pointer++;
        checks <= checks + 1;
        if (framing_pointer >= num_descs || framing_tag != desc_list[framing_pointer].tag) begin
          $display("TEST FAILED %s framing error with tag %h, expected %h", test_name, framing_tag,
                   desc_list[framing_pointer].tag);
          errors <= errors + 1;
        end
        framing_pointer++;
      end

      // input beats
      if (s_enc_tvalid && s_enc_tready) begin
        input_pointer <= input_pointer + 1;
        s_enc_tvalid <= 1'b0;
        last_accept_cycle <= cycle;
        last_accept_tlast <= s_enc_tlast;
      end
      if (!(s_enc_tvalid && !s_enc_tready)) begin
        logic [31:0] next;
        next = (s_enc_tvalid && s_enc_tready) ? input_pointer + 1 : input_pointer;
        if (next < num_inputs && input_kind[next] == KIND_RESET) begin
          s_enc_tvalid <= 1'b0;
          if (s_enc_tvalid && s_enc_tready) begin
            quiet_cycles <= 0;
          end else if (quiet_cycles < 10) begin
            quiet_cycles <= quiet_cycles + 1;
          end else begin
            // reset with the source still offering the tail of the cut block
            int unsigned skip_to;
            skip_to = int'(input_data[next][31:0]);
            for (int unsigned d = 0; d < skip_to; d++) begin
              if (desc_framing[d] && d >= framing_pointer) begin
                $display("TEST FAILED %s framing error of tag %h missing before reset", test_name,
                         desc_list[d].tag);
                errors <= errors + 1;
              end
            end
            rst_n <= 1'b0;
            reset_cycles <= 4;
            quiet_cycles <= 0;
            input_pointer <= next + 1;
            desc_pointer <= skip_to;
            desc_released <= skip_to + 1;
            if (framing_pointer < skip_to) framing_pointer <= skip_to;
            expect_pointer <= first_expect_from(skip_to);
            reset_issued = 1'b1;
            s_enc_tvalid <= 1'b1;
          end
        end else if (next < num_inputs) begin
          s_enc_tvalid <= $urandom_range(99) < valid_percent && !pause_start && pause_left <= 1;
        end
      end

      // output beats
      m_enc_tready <= $urandom_range(99) < ready_percent;
      if (m_enc_tvalid && m_enc_tready) begin
        checks <= checks + 1;
        if (expect_pointer >= num_expects) begin
          $display("TEST FAILED %s extra output beat %h", test_name, m_enc_tdata);
          errors <= errors + 1;
        end else if (m_enc_tdata !== expect_data[expect_pointer] ||
                     {m_enc_tlast, m_enc_tuser} !== expect_flags[expect_pointer]) begin
          $display(
              "TEST FAILED %s block %0d beat %0d: got %h user %b last %b, expected %h flags %b",
              test_name, expect_block[expect_pointer], expect_pointer, m_enc_tdata, m_enc_tuser,
              m_enc_tlast, expect_data[expect_pointer], expect_flags[expect_pointer]);
          errors <= errors + 1;
        end
        if (m_enc_tlast) begin
          blocks_checked <= blocks_checked + 1;
          if (desc_list[expect_block[expect_pointer]].depth_en) begin
            blocks_3d_checked <= blocks_3d_checked + 1;
          end
          last_cycle[expect_block[expect_pointer]] <= cycle;
        end
        // a reset issued in this cycle has already moved the pointer
        if (!reset_issued) expect_pointer <= expect_pointer + 1;
      end
      if (block_sent) begin
        blocks_sent <= blocks_sent + 1;
        if (!(m_enc_tvalid && m_enc_tready && m_enc_tlast)) begin
          $display("TEST FAILED %s block_sent without a last beat", test_name);
          errors <= errors + 1;
        end
      end
    end

    if (errors > 10) begin
      $display("TEST FAILED %s too many errors", test_name);
      $fatal(1);
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s watchdog at cycle %0d, %0d of %0d output beats", test_name, cycle,
               expect_pointer, num_expects);
      $fatal(1);
    end
  end

  // end of test
  always @(posedge clk) begin
    if (rst_n && reset_cycles == 0 && expect_pointer == num_expects &&
        input_pointer == num_inputs && num_expects != 0) begin
      int unsigned steady;
      int unsigned average;
      repeat (200) @(posedge clk);
      if (measure_count >= 3) begin
        steady = last_cycle[measure_first+measure_count-1] -
            last_cycle[measure_first+measure_count-2];
        average = (last_cycle[measure_first+measure_count-1] - last_cycle[measure_first]) /
            (measure_count - 1);
        $display(
            "encoder throughput (256,239)x(256,239): %0d cycles per block steady, %0d average, budget %0d",
            steady, average, BLOCK_BUDGET);
        if (steady > BLOCK_BUDGET || average > BLOCK_BUDGET) begin
          $display("TEST FAILED %s throughput below 400 MB/s", test_name);
          errors++;
        end
      end
      if (desc_pointer != num_descs) begin
        $display("TEST FAILED %s %0d of %0d descriptors taken", test_name, desc_pointer, num_descs);
        errors++;
      end
      for (int unsigned d = framing_pointer; d < num_descs; d++) begin
        if (desc_framing[d]) begin
          $display("TEST FAILED %s framing error of tag %h not reported", test_name,
                   desc_list[d].tag);
          errors++;
        end
      end
      if (descriptor_stalls) begin
        $display(
            "encoder: %0d pushes after a stalled beat, %0d in a source pause, %0d ahead, %0d back-to-back starts",
            late_pushes, paused_pushes, early_pushes, back_to_back);
        if (late_pushes == 0 || paused_pushes == 0 || early_pushes == 0 || back_to_back == 0) begin
          $display("TEST FAILED %s a descriptor timing was not reached", test_name);
          errors++;
        end
      end
      $display("encoder: %0d blocks checked (%0d 3D), %0d beats, %0d checks", blocks_checked,
               blocks_3d_checked, num_expects, checks);
      if (errors == 0 && checks != 0) begin
        $display("TEST PASSED %s", test_name);
        $finish;
      end else begin
        $display("TEST FAILED %s %0d errors", test_name, errors);
        $fatal(1);
      end
    end
  end

endmodule
