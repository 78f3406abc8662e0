module vx_control_completion_formal #(
    parameter bit EARLY_TERM = 1'b1,
    parameter bit RETURN = 1'b1,
    parameter bit ROW_ONLY = 1'b1
) (
    input logic                                clk,
    input logic                                load_start_request,
    input logic                                load_done_request,
    input logic                                unload_done_request,
    input logic                                return_done_request,
    input logic                                return_en,
    input logic                                early_term_en,
    input logic [vx_pkg::HALF_ITER_W-1:0]      max_half_iters,
    input logic                                row_only,
    input logic [                   63:0]      row_map,
    input logic [                   63:0]      load_rows,
    input logic [                   63:0]      load_cols,
    input logic [                   15:0]      report_codeword,
    input logic [                   15:0][3:0] stage_request
);

  import vx_pkg::*;

  // bounds for 64 x 64 blocks at p = 3, from block_start to block_done
  localparam code_e CODE = CODE_N64;
  localparam logic [P_W-1:0] P = 3'd3;
  localparam int unsigned SLOT = slot_cycles(CODE, '0, P);
  localparam int unsigned BEATS = code_n(CODE) / LANES;
  localparam int unsigned GROUPS = code_n(CODE) / NUM_ENGINES;
  localparam int unsigned FIRST_DECISION = 8;
  localparam int unsigned NEXT_DECISION = 16;
  localparam int unsigned DRAIN = 64;
  localparam int unsigned HALF_CYCLES = 4 + ARRAY_READ_LATENCY + (GROUPS - 1) * SLOT
      + engine_latency(
      SLOT
  ) + BEATS + 4;
  localparam int unsigned HALF_BOUND = 1 + HALF_CYCLES + NEXT_DECISION;
  localparam int unsigned TIMER_W = 12;

  // reset in the first cycle, as an edge in simulation
  logic rst_n;

  vx_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                                load_ready;
  logic         [            1:0]      load_buffer;
  logic                                load_start;
  logic                                load_done;
  load_info_t                          load_info;
  logic                                unload_ready;
  logic         [            1:0]      unload_buffer;
  dec_desc_t                           unload_desc;
  status_t                             unload_status;
  logic                                unload_done;
  decode_shape_t                       decode_shape;
  region_req_t                         read_req;
  region_req_t                         write_req;
  logic                                write_valid;
  region_t                             write_region;
  logic         [NUM_ENGINES-1:0]      write_lines;
  logic         [NUM_ENGINES-1:0]      line_start;
  half_cfg_t                           line_cfg;
  logic         [NUM_ENGINES-1:0]      engine_in_valid;
  logic         [           15:0]      report_valid;
  line_report_t [           15:0]      report;
  engine_out_t  [           15:0]      write_data;
  logic         [           15:0][3:0] stage_enable;
  logic         [           63:0]      enable_count;
  logic                                block_start;
  load_info_t                          block_info;
  logic                                half_start;
  logic         [HALF_ITER_W-1:0]      half_index;
  logic                                half_end;
  logic                                decision_valid;
  logic                                decision_stop;
  logic                                decision_reduced;
  logic                                block_done;
  status_t                             block_status;
  region_req_t                         pass_req;
  logic                                pass_valid;
  region_t                             pass_region;
  logic         [            1:0]      pass_read_copy;
  logic                                return_ready;
  logic                                return_done;

  // input unit with free timing
  logic                                loading = 1'b0;

  assign load_start = rst_n && load_start_request && load_ready && !loading;
  assign load_done  = rst_n && load_done_request && loading;

  always_comb begin
    load_info = '0;
    load_info.desc.row_code = CODE;
    load_info.desc.col_code = CODE;
    load_info.desc.p = P;
    load_info.desc.reduced_p = P;
    load_info.desc.max_half_iters = max_half_iters;
    load_info.desc.early_term_en = EARLY_TERM && early_term_en;
    load_info.desc.return_en = RETURN && return_en;
    load_info.desc.row_only = ROW_ONLY && row_only;
    load_info.desc.row_map = MAX_N'(row_map);
    load_info.row_valid = MAX_N'(load_rows);
    load_info.col_valid = MAX_N'(load_cols);
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      loading <= 1'b1;
    end
    if (load_done) begin
      loading <= 1'b0;
    end
  end

  assign unload_done = rst_n && unload_done_request && unload_ready;
  assign return_done = rst_n && return_done_request && return_ready;

  // abstract engines
  // Output comes with the region write and each line is reported in the cycle
  // after its last beat, by the engines that had a line in it. Decisions are
  // held at zero, which leaves every crossing line valid; the free codeword
  // reports still let the controller stop early or run to the limit. Stage
  // enables are free during a half-iteration and for the stage tail after it.
  logic                                   reported = 1'b0;
  logic [                NUM_ENGINES-1:0] reported_lines = '0;
  logic                                   halving = 1'b0;
  logic [$clog2(ENGINE_STAGE_TAIL+1)-1:0] tail = '0;

  always_ff @(posedge clk) begin
    reported <= write_valid && write_region.step == 5'(BEATS - 1);
    reported_lines <= write_lines;
    if (half_start) begin
      halving <= 1'b1;
    end else if (half_end) begin
      halving <= 1'b0;
    end
    if (half_end) begin
      tail <= ($clog2(ENGINE_STAGE_TAIL + 1))'(ENGINE_STAGE_TAIL);
    end else if (tail != '0) begin
      tail <= tail - 1'b1;
    end
  end

  assign report_valid = reported ? reported_lines : '0;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      report[e] = '0;
      report[e].codeword = report_codeword[e];
      write_data[e] = '0;
      stage_enable[e] = (halving || tail != '0) ? stage_request[e] : 4'b0;
    end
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
      .engine_out_valid(write_valid && write_lines[0]),
      .report_valid    (report_valid),
      .block_start     (block_start),
      .block_info      (block_info),
      .half_start      (half_start),
      .half_index      (half_index),
      .half_end        (half_end),
      .decision_valid  (decision_valid),
      .decision_stop   (decision_stop),
      .decision_reduced(decision_reduced),
      .block_done      (block_done),
      .block_status    (block_status),
      .pass_req        (pass_req),
      .return_ready    (return_ready),
      .return_done     (return_done)
  );

  assign write_valid = write_req.valid;
  assign write_region = write_req.region;
  assign write_lines = write_req.lines;
  assign pass_valid = pass_req.valid;
  assign pass_region = pass_req.region;
  assign pass_read_copy = pass_req.ext_copies;

  vx_convergence_ctrl u_convergence (
      .clk             (clk),
      .rst_n           (rst_n),
      .block_start     (block_start),
      .block_info      (block_info),
      .half_start      (half_start),
      .half_index      (half_index),
      .half_end        (half_end),
      .decision_valid  (decision_valid),
      .decision_stop   (decision_stop),
      .decision_reduced(decision_reduced),
      .block_done      (block_done),
      .block_status    (block_status),
      .report_valid    (report_valid),
      .report          (report),
      .write_valid     (write_valid),
      .write_region    (write_region),
      .write_data      (write_data),
      .stage_enable    (stage_enable),
      .enable_count    (enable_count)
  );

  // phases of a block in decoding, each with its own bound
  typedef enum logic [2:0] {
    PHASE_NONE,
    PHASE_FIRST,
    PHASE_GO,
    PHASE_HALF,
    PHASE_NEXT,
    PHASE_DRAIN
  } phase_e;

  localparam int unsigned PHASE_W = 8;

  function automatic logic [TIMER_W-1:0] phase_bound(phase_e phase_in);
    case (phase_in)
      PHASE_FIRST: return TIMER_W'(FIRST_DECISION);
      PHASE_GO:    return TIMER_W'(1);
      PHASE_HALF:  return TIMER_W'(HALF_CYCLES);
      PHASE_NEXT:  return TIMER_W'(NEXT_DECISION);
      PHASE_DRAIN: return TIMER_W'(DRAIN);
      default:     return '0;
    endcase
  endfunction

  phase_e                   phase = PHASE_NONE;
  logic   [    PHASE_W-1:0] phase_timer = '0;
  logic   [HALF_ITER_W-1:0] halves = '0;
  logic   [    TIMER_W-1:0] timer = '0;
  logic   [    TIMER_W-1:0] spent = '0;
  logic   [    TIMER_W-1:0] allowed = '0;
  logic                     decoding;

  assign decoding = phase != PHASE_NONE;

  always_ff @(posedge clk) begin
    if (block_start) begin
      phase       <= PHASE_FIRST;
      phase_timer <= '0;
      halves      <= '0;
      timer       <= '0;
      spent       <= '0;
      allowed     <= '0;
    end else begin
      if (decoding && timer != '1) begin
        timer <= timer + 1'b1;
      end
      if (decoding && phase_timer != '1) begin
        phase_timer <= phase_timer + 1'b1;
      end
      if (block_done) begin
        phase <= PHASE_NONE;
      end else if (decision_valid || half_start || half_end) begin
        phase <= decision_valid ? (decision_stop ? PHASE_DRAIN : PHASE_GO)
            : half_start ? PHASE_HALF : PHASE_NEXT;
        phase_timer <= '0;
        spent <= timer + 1'b1;
        allowed <= allowed + phase_bound(phase);
      end
      if (half_start) begin
        halves <= halves + 1'b1;
      end
    end
  end

  // bound of the block in decoding, set by its own limit
  logic [HALF_ITER_W-1:0] limit;
  logic [    TIMER_W-1:0] bound;

  assign limit = block_info.desc.max_half_iters;
  assign bound = TIMER_W'(FIRST_DECISION + DRAIN) + TIMER_W'(limit) * TIMER_W'(HALF_BOUND);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (max_half_iters <= HALF_ITER_W'(MAX_HALF_ITERS));

      // the register block refuses a row-only block with a limit above 1,
      // an empty map or the return
      if (load_done && ROW_ONLY && row_only) begin
        assume (max_half_iters <= HALF_ITER_W'(1) && row_map != '0 && !(RETURN && return_en));
      end
      if (decoding) begin
        assert (timer < bound);
        assert (TIMER_W'(phase_timer) < phase_bound(phase));
      end
      if (half_start) begin
        assert (halves < limit);
      end
      if (block_done) begin
        assert (block_status.half_iters <= limit);
      end
      if (pass_valid) begin
        assert (pass_read_copy == {halves >= HALF_ITER_W'(2), halves != '0});
      end

      // a 2D block alternates rows and columns on plane 0
      if (write_valid) begin
        assert (!write_region.depth && write_region.plane == '0);
        assert (write_region.column == half_index[0]);
      end
    end
  end

`ifndef SYNTHESIS
  a_block_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) decoding |-> timer < bound);

  a_phase_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding |-> TIMER_W'(phase_timer) < phase_bound(
      phase
  ));

  a_pass_read_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid |-> pass_read_copy == {halves >= HALF_ITER_W'(2), halves != '0});

  a_two_dimensions :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> !write_region.depth && write_region.plane == '0
      && write_region.column == half_index[0]);

  a_half_iterations_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) half_start |-> halves < limit);

  // the budget of the phases behind a block adds up to its bound
  a_phase_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding |-> spent <= allowed && timer == spent + TIMER_W'(phase_timer)
      && allowed + phase_bound(
      phase
  ) <= TIMER_W'(FIRST_DECISION + DRAIN) + TIMER_W'(halves) * TIMER_W'(HALF_BOUND));
`endif

endmodule
