module vx_control_ring_formal (
    input logic clk,
    input logic load_start_request,
    input logic load_done_request,
    input logic decide_request,
    input logic done_request,
    input logic unload_done_request,
    input logic return_en_request,
    input logic return_done_request
);

  import vx_pkg::*;

  // tags count modulo four, which is enough to see a block of a ring of
  // three lost, repeated or out of order
  localparam int unsigned COUNT_W = 2;

  // Blocks are (64,57)-squared codes shortened to 32 x 32, which keeps the
  // return pass at two groups of four words.
  localparam short_t SHORT = short_t'(short_max(CODE_N64));
  localparam int unsigned PASS_WORDS = line_words(CODE_N64, SHORT);
  localparam int unsigned PASS_GROUPS = line_n(CODE_N64, SHORT) / NUM_ENGINES;
  localparam int unsigned PASS_REQUESTS = PASS_GROUPS * PASS_WORDS;
  localparam int unsigned WORD_SHIFT = $clog2(PASS_WORDS);
  localparam int unsigned PASS_W = $clog2(PASS_REQUESTS + 1);
  localparam int unsigned LANDING_W = $clog2(ARRAY_PASS_LATENCY + 1);

  // reset in the first cycle, as an edge in simulation
  logic rst_n;

  vx_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                          load_ready;
  logic       [             1:0] load_buffer;
  logic                          load_start;
  logic                          load_done;
  load_info_t                    load_info;
  logic                          unload_ready;
  logic       [             1:0] unload_buffer;
  dec_desc_t                     unload_desc;
  status_t                       unload_status;
  logic                          unload_done;
  decode_shape_t                 decode_shape;
  region_req_t                   read_req;
  region_req_t                   write_req;
  logic                          read_valid;
  logic                          write_valid;
  region_t                       write_region;
  logic       [ NUM_ENGINES-1:0] line_start;
  half_cfg_t                     line_cfg;
  logic       [ NUM_ENGINES-1:0] engine_in_valid;
  logic                          block_start;
  load_info_t                    block_info;
  logic                          half_start;
  logic       [ HALF_ITER_W-1:0] half_index;
  logic                          half_end;
  logic                          decision_valid;
  logic                          block_done;
  status_t                       block_status;
  region_req_t                   pass_req;
  logic                          pass_valid;
  region_t                       pass_region;
  logic       [             1:0] pass_read_copy;
  logic                          return_ready;
  logic                          return_done;

  // input unit: one block at a time, tagged in load order, with a free
  // return enable that the harness records for each block
  logic                          loading = 1'b0;
  logic       [     COUNT_W-1:0] load_count = '0;
  logic       [             2:0] in_flight = '0;
  logic       [(1<<COUNT_W)-1:0] framed = '0;

  assign load_start = rst_n && load_start_request && load_ready && !loading;
  assign load_done  = rst_n && load_done_request && loading;

  always_comb begin
    load_info = '0;
    load_info.desc.tag = tag_t'(load_count);
    load_info.desc.row_code = CODE_N64;
    load_info.desc.col_code = CODE_N64;
    load_info.desc.p = 3'd3;
    load_info.desc.reduced_p = 3'd3;
    load_info.desc.row_short = SHORT;
    load_info.desc.col_short = SHORT;
    load_info.desc.return_en = return_en_request;
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      loading <= 1'b1;
    end
    if (load_done) begin
      loading            <= 1'b0;
      load_count         <= load_count + 1'b1;
      framed[load_count] <= return_en_request;
    end
  end

  // controller: every block stops after a free delay, without success, so
  // that a block with the return enabled has a frame
  logic    deciding = 1'b0;
  logic    finishing = 1'b0;
  status_t finished_status;

  assign decision_valid = deciding && decide_request;
  assign block_done = (finishing || decision_valid) && done_request;

  always_comb begin
    finished_status = '0;
    finished_status.tag = block_info.desc.tag;
    finished_status.return_frame = block_info.desc.return_en;
  end

  assign block_status = finished_status;

  always_ff @(posedge clk) begin
    if (block_start) begin
      deciding <= 1'b1;
    end else if (decision_valid) begin
      deciding <= 1'b0;
    end
    if (block_done) begin
      finishing <= 1'b0;
    end else if (decision_valid) begin
      finishing <= 1'b1;
    end
  end

  // Return pass: the block at done_count sends every region of its rows in
  // order, one a cycle from the cycle after block_done, and is decoded when
  // the last write has landed, ARRAY_PASS_LATENCY cycles later.
  logic [  COUNT_W-1:0] decode_count = '0;
  logic [  COUNT_W-1:0] done_count = '0;
  logic [  COUNT_W-1:0] ready_count = '0;
  logic [   PASS_W-1:0] pass_sent = '0;
  logic [   PASS_W-1:0] pass_left = '0;
  logic [LANDING_W-1:0] landing = '0;
  logic                 passing;
  logic                 decode_ends;

  assign passing = done_count != ready_count;
  assign decode_ends = (block_done && !framed[done_count]) || landing == LANDING_W'(1);

  always_ff @(posedge clk) begin
    if (block_start) begin
      decode_count <= decode_count + 1'b1;
    end
    if (block_done) begin
      done_count <= done_count + 1'b1;
    end
    if (decode_ends) begin
      ready_count <= ready_count + 1'b1;
    end
    if (block_done && framed[done_count]) begin
      pass_sent <= '0;
      pass_left <= PASS_W'(PASS_REQUESTS);
    end else if (pass_valid) begin
      pass_sent <= pass_sent + 1'b1;
      pass_left <= pass_left - 1'b1;
    end
    if (pass_valid && pass_left == PASS_W'(1)) begin
      landing <= LANDING_W'(ARRAY_PASS_LATENCY);
    end else if (landing != '0) begin
      landing <= landing - 1'b1;
    end
  end

  // output unit and return unit, each with free timing: the block at
  // unload_count leaves once it is unloaded and, with a frame, returned
  logic [COUNT_W-1:0] unload_count = '0;
  logic               unloaded = 1'b0;
  logic               returned = 1'b0;
  logic               leaves;
  logic               unload_expected = 1'b0;
  logic               return_expected = 1'b0;

  logic [COUNT_W-1:0] waiting;
  logic [COUNT_W-1:0] decoded;

  assign waiting = load_count - decode_count;
  assign decoded = ready_count - unload_count;
  assign unload_done = rst_n && unload_done_request && unload_ready;
  assign return_done = rst_n && return_done_request && return_ready;
  assign leaves = (unloaded || unload_done) && (!framed[unload_count] || returned || return_done);

  always_ff @(posedge clk) begin
    if (leaves) begin
      unload_count <= unload_count + 1'b1;
      unloaded     <= 1'b0;
      returned     <= 1'b0;
    end else begin
      if (unload_done) begin
        unloaded <= 1'b1;
      end
      if (return_done) begin
        returned <= 1'b1;
      end
    end
    in_flight <= in_flight + 3'(load_start) - 3'(leaves);
    unload_expected <= rst_n && decoded != '0 && !unloaded && !unload_done;
    return_expected <= rst_n && decoded != '0 && framed[unload_count] && !returned && !return_done;
  end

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
      .engine_out_valid(write_valid),
      .report_valid    ('0),
      .block_start     (block_start),
      .block_info      (block_info),
      .half_start      (half_start),
      .half_index      (half_index),
      .half_end        (half_end),
      .decision_valid  (decision_valid),
      .decision_stop   (1'b1),
      .decision_reduced(1'b0),
      .block_done      (block_done),
      .block_status    (block_status),
      .pass_req        (pass_req),
      .return_ready    (return_ready),
      .return_done     (return_done)
  );

  assign read_valid = read_req.valid;
  assign write_valid = write_req.valid;
  assign write_region = write_req.region;
  assign pass_valid = pass_req.valid;
  assign pass_region = pass_req.region;
  assign pass_read_copy = pass_req.ext_copies;

  // blocks enter decoding and leave in load order on both outputs, each
  // exactly once
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (block_start) begin
        assert (block_info.desc.tag == tag_t'(decode_count));
        assert (decode_count != load_count);
      end
      if (unload_done) begin
        assert (unload_desc.tag == tag_t'(unload_count));
        assert (unload_status.tag == tag_t'(unload_count));
        assert (decoded != '0 && !unloaded);
      end
      if (return_done) begin
        assert (unload_desc.tag == tag_t'(unload_count));
        assert (unload_status.tag == tag_t'(unload_count) && unload_status.return_frame);
        assert (decoded != '0 && framed[unload_count] && !returned);
      end
      assert (!half_start && !read_valid);

      // the pass: every region of the block once, in order, and no copy read
      // after zero half-iterations
      if (pass_valid) begin
        assert (pass_left != '0);
        assert (pass_region.column == 1'b0 && pass_region.depth == 1'b0);
        assert (pass_region.plane == '0);
        assert (pass_region.group == 5'(pass_sent >> WORD_SHIFT));
        assert (pass_region.step == 5'(pass_sent & PASS_W'(PASS_WORDS - 1)));
        assert (pass_read_copy == 2'b00);
      end
      assert (pass_left == '0 || pass_valid);
      assert (landing == '0 || (pass_left == '0 && !block_start));

      // ready levels, exactly a cycle after the state that raises them
      assert (unload_ready == unload_expected);
      assert (return_ready == return_expected);

      // counts of the blocks in each part of the ring
      assert (in_flight <= 3'(NUM_BUFFERS));
      assert (decode_count == done_count || decode_count == done_count + 1'b1);
      assert (done_count == ready_count || done_count == ready_count + 1'b1);
      assert (3'(waiting) + 3'(decoded) + 3'(decode_count != done_count) + 3'(passing)
          + 3'(loading) == in_flight);
      assert (!passing || decode_count == done_count);
      assert (passing == (pass_left != '0 || landing != '0));
      assert (!deciding || !finishing);
      assert ((deciding || finishing) == (decode_count != done_count));
      assert (!load_ready || in_flight < 3'(NUM_BUFFERS));
      assert (!unloaded || !returned);

      // links to the scheduler's own state, which the unbounded proof needs
      assert (u_scheduler.u_ring.unloaded == unloaded);
      assert (u_scheduler.u_ring.returned == returned);
      assert (u_scheduler.pass_active == (pass_left != '0));
      assert (u_scheduler.pass_landing == (landing == '0 ? '0
          : ARRAY_PASS_LATENCY'(1) << (ARRAY_PASS_LATENCY - 32'(landing))));
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        if (32'(u_scheduler.u_ring.buffer_state[b]) >= 2) begin
          assert (framed[COUNT_W'(u_scheduler.u_ring.buffer_info[b].desc.tag)]
              == u_scheduler.u_ring.buffer_info[b].desc.return_en);
        end
        if (32'(u_scheduler.u_ring.buffer_state[b]) >= 4) begin
          assert (u_scheduler.u_ring.buffer_status[b].return_frame
              == u_scheduler.u_ring.buffer_info[b].desc.return_en);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_decode_in_load_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start |-> block_info.desc.tag == tag_t'(decode_count) && decode_count != load_count);

  a_unload_in_load_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_done |-> unload_desc.tag == tag_t'(unload_count)
      && unload_status.tag == tag_t'(unload_count) && decoded != '0 && !unloaded);

  a_return_in_load_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_done |-> unload_status.tag == tag_t'(unload_count) && unload_status.return_frame
      && decoded != '0 && framed[unload_count] && !returned);

  a_pass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid |-> pass_left != '0 && pass_region.column == 1'b0 && pass_region.depth == 1'b0
      && pass_region.plane == '0 && pass_region.group == 5'(pass_sent >> WORD_SHIFT)
      && pass_region.step == 5'(pass_sent & PASS_W'(PASS_WORDS - 1)));

  a_ready_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_ready == unload_expected && return_ready == return_expected);

  a_blocks_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= 3'(NUM_BUFFERS) && 3'(waiting) + 3'(decoded) + 3'(decode_count != done_count)
      + 3'(passing) + 3'(loading) == in_flight);
`endif

endmodule
