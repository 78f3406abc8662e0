module tb_scheduler;

  import vx_pkg::*;

  localparam int unsigned TIMEOUT = 400_000;

  // shapes: row, column and depth code and shortening, p, limit, return
  typedef struct {
    string       name;
    code_e       row_code;
    int unsigned row_short;
    code_e       col_code;
    int unsigned col_short;
    logic        depth_en;
    code_e       depth_code;
    int unsigned depth_short;
    int unsigned p;
    int unsigned limit;
    logic        return_en;
  } shape_t;

  shape_t shapes[$];

  initial begin
    shapes.push_back('{"2D 64 x 64", CODE_N64, 0, CODE_N64, 0, 1'b0, CODE_N64, 0, 3, 3, 1'b1});
    shapes.push_back('{"2D 40 x 40", CODE_N64, 3, CODE_N64, 3, 1'b0, CODE_N64, 0, 4, 2, 1'b1});
    shapes.push_back('{"2D 256 x 136", CODE_N256, 0, CODE_N256, 15, 1'b0, CODE_N64, 0, 3, 1, 1'b0});
    shapes.push_back('{"40 x 40 x 40 p3", CODE_N64, 3, CODE_N64, 3, 1'b1, CODE_N64, 3, 3, 4, 1'b1});
    shapes.push_back('{"40 x 40 x 40 p5", CODE_N64, 3, CODE_N64, 3, 1'b1, CODE_N64, 3, 5, 3, 1'b0});
    shapes.push_back('{"48 x 40 x 32", CODE_N64, 2, CODE_N64, 3, 1'b1, CODE_N64, 4, 4, 6, 1'b1});
    shapes.push_back('{"32 x 32 x 64", CODE_N64, 4, CODE_N64, 4, 1'b1, CODE_N128, 8, 3, 3, 1'b1});
    shapes.push_back('{"64 x 32 x 32", CODE_N128, 8, CODE_N64, 4, 1'b1, CODE_N64, 4, 3, 3, 1'b0});
    shapes.push_back('{"32 x 40 x 48", CODE_N64, 4, CODE_N64, 3, 1'b1, CODE_N64, 2, 3, 2, 1'b1});
  end

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic                            load_ready;
  logic          [            1:0] load_buffer;
  logic                            load_start;
  logic                            load_done;
  load_info_t                      load_info;
  logic                            unload_ready;
  logic          [            1:0] unload_buffer;
  dec_desc_t                       unload_desc;
  status_t                         unload_status;
  logic                            unload_done;
  decode_shape_t                   decode_shape;
  region_req_t                     read_req;
  region_req_t                     write_req;
  logic          [NUM_ENGINES-1:0] line_start;
  half_cfg_t                       line_cfg;
  logic          [NUM_ENGINES-1:0] engine_in_valid;
  logic                            engine_out_valid;
  logic          [NUM_ENGINES-1:0] report_valid;
  logic                            block_start;
  load_info_t                      block_info;
  logic                            half_start;
  logic          [HALF_ITER_W-1:0] half_index;
  logic                            half_end;
  logic                            decision_valid;
  logic                            decision_stop;
  logic                            block_done;
  status_t                         block_status;
  region_req_t                     pass_req;
  logic                            return_ready;
  logic                            return_done;

  vx_iteration_scheduler u_scheduler (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_ready      (load_ready),
      .load_buffer     (load_buffer),
      .load_start      (load_start),
      .load_done       (load_done),
      .load_info       (load_info),
      .unload_ready    (unload_ready),
      .unload_buffer   (unload_buffer),
      .unload_desc     (unload_desc),
      .unload_status   (unload_status),
      .unload_done     (unload_done),
      .decode_shape    (decode_shape),
      .read_req        (read_req),
      .write_req       (write_req),
      .line_start      (line_start),
      .line_cfg        (line_cfg),
      .engine_in_valid (engine_in_valid),
      .engine_out_valid(engine_out_valid),
      .report_valid    (report_valid),
      .block_start     (block_start),
      .block_info      (block_info),
      .half_start      (half_start),
      .half_index      (half_index),
      .half_end        (half_end),
      .decision_valid  (decision_valid),
      .decision_stop   (decision_stop),
      .decision_reduced(1'b0),
      .block_done      (block_done),
      .block_status    (block_status),
      .pass_req        (pass_req),
      .return_ready    (return_ready),
      .return_done     (return_done)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic int unsigned length(code_e code, int unsigned shortening);
    return code_n(code) - 8 * shortening;
  endfunction

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return a > b ? a : b;
  endfunction

  // expected regions of one half-iteration or of the return pass, in order
  typedef struct {
    region_t                region;
    logic [NUM_ENGINES-1:0] lines;
  } beat_t;

  shape_t current;
  int unsigned n_r, n_c, n_d, planes;
  beat_t expected[$];
  int unsigned beats_per_slot;
  int unsigned slot;

  function automatic region_t make_region(logic depth, logic column, int unsigned plane,
                                          int unsigned group, int unsigned step);
    region_t region;
    region.depth  = depth;
    region.column = column;
    region.plane  = plane_t'(plane);
    region.group  = 5'(group);
    region.step   = 5'(step);
    return region;
  endfunction

  // the dispatch table of a 3D block, with one plane and no depth lines in 2D
  task automatic plan_half(dim_e dimension);
    int unsigned groups;
    logic [NUM_ENGINES-1:0] lines;
    expected.delete();
    case (dimension)
      DIM_ROW: begin
        groups = (n_c + 15) / 16;
        beats_per_slot = n_r / 8;
        slot = max2(n_r / 8, 1 << current.p);
        for (int z = 0; z < planes; z++) begin
          for (int g = 0; g < groups; g++) begin
            lines = (16 * g + 16 > n_c) ? 16'h00ff : 16'hffff;
            for (int j = 0; j < n_r / 8; j++) begin
              expected.push_back('{make_region(1'b0, 1'b0, z, g, j), lines});
            end
          end
        end
      end
      DIM_COLUMN: begin
        groups = (n_r + 15) / 16;
        beats_per_slot = n_c / 8;
        slot = max2(n_c / 8, 1 << current.p);
        for (int z = 0; z < planes; z++) begin
          for (int g = 0; g < groups; g++) begin
            lines = (16 * g + 16 > n_r) ? 16'h00ff : 16'hffff;
            for (int s = 0; s < n_c / 8; s++) begin
              expected.push_back('{make_region(1'b0, 1'b1, z, g, s), lines});
            end
          end
        end
      end
      default: begin
        beats_per_slot = n_d / 8;
        slot = max2(n_d / 8, 1 << current.p);
        for (int g = 0; g < n_c / 2; g++) begin
          for (int s = 0; s < n_r / 8; s++) begin
            for (int t = 0; t < n_d / 8; t++) begin
              expected.push_back('{make_region(1'b1, 1'b0, t, g, s), 16'hffff});
            end
          end
        end
      end
    endcase
  endtask

  // every row region of every plane, one a cycle
  task automatic plan_pass();
    expected.delete();
    for (int z = 0; z < planes; z++) begin
      for (int g = 0; g < (n_c + 15) / 16; g++) begin
        for (int j = 0; j < n_r / 8; j++) begin
          expected.push_back('{make_region(1'b0, 1'b0, z, g, j), 16'hffff});
        end
      end
    end
  endtask

  // inputs
  initial begin
    load_start  = 1'b0;
    load_done   = 1'b0;
    load_info   = '0;
    unload_done = 1'b0;
    return_done = 1'b0;
  end

  // abstract engines: output with the write, report after the last beat of a slot
  int unsigned write_index;

  assign engine_out_valid = write_req.valid && write_req.lines[0];

  // controller: a decision three cycles after block_start and half_end
  int unsigned halves_run;
  int unsigned decide_in;

  always @(posedge clk) begin
    if (!rst_n) begin
      decide_in <= 0;
    end else if (block_start || half_end) begin
      decide_in <= 3;
    end else if (decide_in != 0) begin
      decide_in <= decide_in - 1;
    end
  end

  assign decision_valid = decide_in == 1;
  assign decision_stop = halves_run >= current.limit;
  assign block_done = decision_valid && decision_stop;

  always_comb begin
    block_status = '0;
    block_status.tag = block_info.desc.tag;
    block_status.return_frame = block_info.desc.return_en;
    block_status.half_iters = HALF_ITER_W'(halves_run);
  end

  // read, write and pass beats against the plan, with the slot timing
  int unsigned read_index;
  int unsigned pass_index;
  int unsigned first_read;
  int unsigned first_write;
  int unsigned half_began;
  int unsigned half_cycles[3];
  int unsigned last_write_copy;
  dim_e dimension;

  function automatic string show(region_t region);
    return $sformatf(
        "depth %0d column %0d plane %0d group %0d step %0d",
        region.depth,
        region.column,
        region.plane,
        region.group,
        region.step
    );
  endfunction

  task automatic check_beat(string port, region_req_t request, int unsigned index,
                            int unsigned first, int unsigned latency);
    int unsigned due;
    checks++;
    if (index >= expected.size()) begin
      fail($sformatf("%s beat %0d past the %0d planned", port, index, expected.size()));
      return;
    end
    if (request.region != expected[index].region || request.lines != expected[index].lines) begin
      fail($sformatf(
           "%s beat %0d: %s lines %h, expected %s lines %h",
           port,
           index,
           show(
               request.region
           ),
           request.lines,
           show(
               expected[index].region
           ),
           expected[index].lines
           ));
    end
    due = first + latency + (index / beats_per_slot) * slot + index % beats_per_slot;
    if (cycle != due) begin
      fail($sformatf("%s beat %0d at cycle %0d, due at %0d", port, index, cycle, due));
    end
  endtask

  always @(posedge clk) begin
    report_valid <= '0;
    if (rst_n) begin
      if (half_start) begin
        dimension = half_dim(half_index, current.depth_en);
        plan_half(dimension);
        read_index  = 0;
        write_index = 0;
        half_began  = cycle;
      end
      if (read_req.valid) begin
        if (read_index == 0) begin
          first_read = cycle;
          checks++;
          if (line_cfg.code != (dimension == DIM_ROW ? current.row_code
              : dimension == DIM_COLUMN ? current.col_code : current.depth_code)
              || 32'(line_cfg.shortening) != (dimension == DIM_ROW ? current.row_short
              : dimension == DIM_COLUMN ? current.col_short : current.depth_short)
              || 32'(line_cfg.p) != current.p || line_cfg.first_half != (halves_run == 0)) begin
            fail($sformatf("line settings of half-iteration %0d", halves_run));
          end
          checks++;
          if (halves_run == 0 ? read_req.ext_copies != '0
              : read_req.ext_copies != ext_copies_t'(1 << last_write_copy)) begin
            fail($sformatf("half-iteration %0d reads copies %b", halves_run, read_req.ext_copies));
          end
        end
        check_beat("read", read_req, read_index, first_read, 0);
        read_index++;
      end
      if (write_req.valid) begin
        if (write_index == 0) begin
          first_write = cycle;
          checks++;
          if (cycle - first_read != ARRAY_READ_LATENCY + engine_latency(slot)) begin
            fail($sformatf("first write %0d cycles after the first read", cycle - first_read));
          end
          checks++;
          if (write_req.ext_copies == read_req.ext_copies && halves_run != 0) begin
            fail("half-iteration writes the copy it reads");
          end
          if (write_req.ext_copies != '0) begin
            last_write_copy = write_req.ext_copies[1];
          end
        end
        check_beat("write", write_req, write_index, first_write, 0);
        if (write_index % beats_per_slot == beats_per_slot - 1) begin
          report_valid <= write_req.lines;
        end
        write_index++;
      end
      if (half_end) begin
        checks++;
        if (read_index != expected.size() || write_index != expected.size()) begin
          fail($sformatf(
               "half-iteration %0d ended after %0d reads and %0d writes of %0d",
               halves_run,
               read_index,
               write_index,
               expected.size()
               ));
        end
        half_cycles[dimension] = cycle - half_began;
        $display("%s: half-iteration %0d (%s) %0d cycles, %0d slots of %0d", current.name,
                 halves_run, dimension.name(), cycle - half_began,
                 expected.size() / beats_per_slot, slot);
        halves_run++;
      end
      if (block_done && block_info.desc.return_en) begin
        plan_pass();
        pass_index = 0;
        beats_per_slot = 1;
        slot = 1;
        first_read = cycle + 1;
      end
      if (pass_req.valid) begin
        check_beat("pass", pass_req, pass_index, first_read, 0);
        checks++;
        if (pass_req.ext_copies != {halves_run >= 2, halves_run >= 1}) begin
          fail($sformatf("return pass reads copies %b", pass_req.ext_copies));
        end
        pass_index++;
      end
    end
  end

  // block shape on the array port
  always @(posedge clk) begin
    if (rst_n && half_start) begin
      checks++;
      if (decode_shape.depth_en != current.depth_en
          || (current.depth_en && (decode_shape.depth_code != current.depth_code
          || 32'(decode_shape.depth_short) != current.depth_short))
          || decode_shape.row_code != current.row_code || decode_shape.col_code != current.col_code) begin
        fail("decode shape differs from the descriptor");
      end
    end
  end

  task automatic run_block(shape_t shape, int unsigned tag);
    current = shape;
    n_r = length(shape.row_code, shape.row_short);
    n_c = length(shape.col_code, shape.col_short);
    n_d = shape.depth_en ? length(shape.depth_code, shape.depth_short) : 1;
    planes = shape.depth_en ? n_d : 1;
    halves_run = 0;
    pass_index = 0;
    wait (load_ready);
    @(negedge clk);
    load_info = '0;
    load_info.desc.tag = tag_t'(tag);
    load_info.desc.row_code = shape.row_code;
    load_info.desc.row_short = short_t'(shape.row_short);
    load_info.desc.col_code = shape.col_code;
    load_info.desc.col_short = short_t'(shape.col_short);
    load_info.desc.depth_en = shape.depth_en;
    load_info.desc.depth_code = shape.depth_en ? shape.depth_code : CODE_N64;
    load_info.desc.depth_short = shape.depth_en ? short_t'(shape.depth_short) : '0;
    load_info.desc.p = P_W'(shape.p);
    load_info.desc.reduced_p = P_W'(shape.p);
    load_info.desc.max_half_iters = HALF_ITER_W'(shape.limit);
    load_info.desc.return_en = shape.return_en;
    load_start = 1'b1;
    @(negedge clk);
    load_start = 1'b0;
    repeat (4) @(negedge clk);
    load_done = 1'b1;
    @(negedge clk);
    load_done = 1'b0;
    wait (unload_ready);
    @(negedge clk);
    unload_done = 1'b1;
    @(negedge clk);
    unload_done = 1'b0;
    if (shape.return_en) begin
      wait (return_ready);
      @(negedge clk);
      checks++;
      if (pass_index != expected.size()) begin
        fail($sformatf("return pass of %0d requests, %0d planned", pass_index, expected.size()));
      end
      return_done = 1'b1;
      @(negedge clk);
      return_done = 1'b0;
    end
    checks++;
    if (halves_run != shape.limit) begin
      fail($sformatf("%0d half-iterations run, limit %0d", halves_run, shape.limit));
    end
    repeat (4) @(negedge clk);
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #0;
    foreach (shapes[i]) begin
      run_block(shapes[i], i);
    end
    if (errors == 0 && checks > 0) begin
      $display("scheduler: %0d checks, %0d blocks", checks, shapes.size());
      $display("TEST PASSED scheduler");
    end else begin
      $display("TEST FAILED scheduler: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("TEST FAILED scheduler: timeout at cycle %0d", cycle);
    $finish;
  end

endmodule
