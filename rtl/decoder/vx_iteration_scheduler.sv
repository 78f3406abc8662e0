module vx_iteration_scheduler
  import vx_pkg::*;
#(
    parameter vx_cfg_t CFG = VX_CFG
) (
    input  logic                         clk,
    input  logic                         rst_n,
    output logic                         load_ready,
    output logic       [            1:0] load_buffer,
    input  logic                         load_start,
    input  logic                         load_done,
    input  load_info_t                   load_info,
    output logic                         unload_ready,
    output logic       [            1:0] unload_buffer,
    output dec_desc_t                    unload_desc,
    output status_t                      unload_status,
    input  logic                         unload_done,
    output logic       [            1:0] decode_buffer,
    output code_e                        decode_row_code,
    output short_t                       decode_row_short,
    output code_e                        decode_col_code,
    output short_t                       decode_col_short,
    output logic                         read_valid,
    output region_t                      read_region,
    output logic                         read_ext_enable,
    output logic                         read_ext_copy,
    output logic                         write_valid,
    output region_t                      write_region,
    output logic                         write_ext_enable,
    output logic                         write_ext_copy,
    output logic       [NUM_ENGINES-1:0] line_start,
    output half_cfg_t                    line_cfg,
    output logic       [NUM_ENGINES-1:0] engine_in_valid,
    input  logic                         engine_out_valid,
    input  logic       [NUM_ENGINES-1:0] report_valid,
    output logic                         block_start,
    output load_info_t                   block_info,
    output logic                         half_start,
    output logic       [HALF_ITER_W-1:0] half_index,
    output logic                         half_end,
    input  logic                         decision_valid,
    input  logic                         decision_stop,
    input  logic                         decision_reduced,
    input  logic                         block_done,
    input  status_t                      block_status
);

  localparam int unsigned BUFFER_W = 2;
  localparam int unsigned LATENCY_W = 8;
  localparam int unsigned GROUP_COUNT_W = 5;

  typedef enum logic [2:0] {
    BUFFER_FREE,
    BUFFER_LOADING,
    BUFFER_LOADED,
    BUFFER_DECODING,
    BUFFER_DECODED,
    BUFFER_UNLOADING
  } buffer_state_e;

  typedef enum logic [1:0] {
    DECODE_IDLE,
    DECODE_DECIDE,
    DECODE_RUN,
    DECODE_FINISH
  } decode_state_e;

  function automatic logic [BUFFER_W-1:0] ring_next(logic [BUFFER_W-1:0] buffer);
    return (buffer == BUFFER_W'(NUM_BUFFERS - 1)) ? '0 : buffer + 1'b1;
  endfunction

  // buffer ring
  buffer_state_e                buffer_state         [NUM_BUFFERS];
  load_info_t                   buffer_info          [NUM_BUFFERS];
  status_t                      buffer_status        [NUM_BUFFERS];
  logic          [BUFFER_W-1:0] load_pointer;
  logic          [BUFFER_W-1:0] decode_pointer;
  logic          [BUFFER_W-1:0] unload_pointer;

  // decode_buffer has a copy of the pointer of its own, because
  // decode_pointer selects the wide load information
  (* keep *) logic          [BUFFER_W-1:0] decode_buffer_q;

  decode_state_e                decode_state;
  logic                         block_complete;
  logic                         block_begin;

  // the pointers never reach 3, which reads as the last buffer
  buffer_state_e                load_state;
  buffer_state_e                load_next_state;
  buffer_state_e                decode_pointer_state;
  buffer_state_e                unload_state;
  load_info_t                   decode_info;
  dec_desc_t                    unload_descriptor;
  status_t                      unload_record;

  always_comb begin
    unique case (load_pointer)
      2'd0: begin
        load_state      = buffer_state[0];
        load_next_state = buffer_state[1];
      end
      2'd1: begin
        load_state      = buffer_state[1];
        load_next_state = buffer_state[2];
      end
      default: begin
        load_state      = buffer_state[2];
        load_next_state = buffer_state[0];
      end
    endcase
    unique case (decode_pointer)
      2'd0: begin
        decode_pointer_state = buffer_state[0];
        decode_info          = buffer_info[0];
      end
      2'd1: begin
        decode_pointer_state = buffer_state[1];
        decode_info          = buffer_info[1];
      end
      default: begin
        decode_pointer_state = buffer_state[2];
        decode_info          = buffer_info[2];
      end
    endcase
    unique case (unload_pointer)
      2'd0: begin
        unload_state = buffer_state[0];
        unload_descriptor = buffer_info[0].desc;
        unload_record = buffer_status[0];
      end
      2'd1: begin
        unload_state = buffer_state[1];
        unload_descriptor = buffer_info[1].desc;
        unload_record = buffer_status[1];
      end
      default: begin
        unload_state = buffer_state[2];
        unload_descriptor = buffer_info[2].desc;
        unload_record = buffer_status[2];
      end
    endcase
  end

  // While a block loads, load_ready looks ahead to the buffer after it. The
  // input unit registers load_ready and starts only after load_done, when the
  // pointer has moved on, so the next block can follow without a lost cycle.
  assign load_ready = load_state == BUFFER_FREE
      || (load_state == BUFFER_LOADING && load_next_state == BUFFER_FREE);
  assign load_buffer = load_pointer;
  assign unload_buffer = unload_pointer;
  assign decode_buffer = decode_buffer_q;

  // The unload outputs are registered. unload_ready rises a cycle after the
  // buffer is decoded and falls in the cycle after unload_done, so that the
  // registered record is that of the buffer named by unload_buffer.
  logic unload_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_ready_q <= 1'b0;
    end else begin
      unload_ready_q <= (unload_state == BUFFER_DECODED || unload_state == BUFFER_UNLOADING)
          && !unload_done;
    end
  end

  always_ff @(posedge clk) begin
    unload_desc   <= unload_descriptor;
    unload_status <= unload_record;
  end

  assign unload_ready = unload_ready_q;

  // block_start follows block_begin by a cycle, so the registered record is
  // already that of the new block when the controller takes it
  always_ff @(posedge clk) begin
    block_info <= decode_info;
  end

  assign decode_row_code = block_info.desc.row_code;
  assign decode_row_short = block_info.desc.row_short;
  assign decode_col_code = block_info.desc.col_code;
  assign decode_col_short = block_info.desc.col_short;

  assign block_begin = decode_state == DECODE_IDLE && decode_pointer_state == BUFFER_LOADED;
  assign block_complete = block_done
      && (decode_state == DECODE_FINISH
          || (decode_state == DECODE_DECIDE && decision_valid && decision_stop));

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_buffer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_state[b] <= BUFFER_FREE;
      end else begin
        unique case (buffer_state[b])
          BUFFER_FREE: begin
            if (load_start && load_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_LOADING;
            end
          end
          BUFFER_LOADING: begin
            if (load_done && load_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_LOADED;
            end
          end
          BUFFER_LOADED: begin
            if (block_begin && decode_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_DECODING;
            end
          end
          BUFFER_DECODING: begin
            if (block_complete && decode_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_DECODED;
            end
          end
          BUFFER_DECODED: begin
            if (unload_done && unload_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_FREE;
            end else if (unload_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_UNLOADING;
            end
          end
          BUFFER_UNLOADING: begin
            if (unload_done && unload_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_FREE;
            end
          end
          default: begin
            buffer_state[b] <= BUFFER_FREE;
          end
        endcase
      end
    end

    // A buffer follows load_info while it loads and block_status while it
    // decodes, and keeps the values of the cycle in which it leaves that
    // state. The wide enables then come from the buffer state, and no input
    // port drives them.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_info[b]   <= '0;
        buffer_status[b] <= '0;
      end else begin
        if (buffer_state[b] == BUFFER_LOADING) begin
          buffer_info[b] <= load_info;
        end
        if (buffer_state[b] == BUFFER_DECODING) begin
          buffer_status[b] <= block_status;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pointer    <= '0;
      decode_pointer  <= '0;
      decode_buffer_q <= '0;
      unload_pointer  <= '0;
    end else begin
      if (load_done) begin
        load_pointer <= ring_next(load_pointer);
      end
      if (block_complete) begin
        decode_pointer  <= ring_next(decode_pointer);
        decode_buffer_q <= ring_next(decode_buffer_q);
      end
      if (unload_done) begin
        unload_pointer <= ring_next(unload_pointer);
      end
    end
  end

  // settings of the next half-iteration
  // the fields that only the controller reads are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  dec_desc_t                   desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        reduced;
  logic                        use_reduced;
  logic                        half_column;
  code_e                       half_code;
  code_e                       cross_code;
  short_t                      half_short;
  short_t                      cross_short;
  logic      [            8:0] cross_lines;
  logic      [            4:0] cross_groups;
  logic      [        P_W-1:0] half_p;
  logic      [     SLOT_W-1:0] half_slot;
  logic      [  LATENCY_W-1:0] half_latency;
  logic      [     SLOT_W-1:0] full_slot;
  logic      [     SLOT_W-1:0] reduced_slot;
  logic      [  LATENCY_W-1:0] full_latency;
  logic      [  LATENCY_W-1:0] reduced_latency;
  logic      [HALF_ITER_W-1:0] half_count;
  logic                        half_go;

  assign desc = block_info.desc;
  assign half_go = decode_state == DECODE_DECIDE && decision_valid && !decision_stop;
  assign use_reduced = reduced || decision_reduced;
  assign half_column = half_count[0];
  assign half_code = half_column ? desc.col_code : desc.row_code;
  assign cross_code = half_column ? desc.row_code : desc.col_code;
  assign half_short = half_column ? desc.col_short : desc.row_short;
  assign cross_short = half_column ? desc.row_short : desc.col_short;
  assign half_p = use_reduced ? desc.reduced_p : desc.p;

  // Both slots are formed from the descriptor, and decision_reduced only
  // selects one of them, so the controller's port reaches the timing
  // registers through a multiplexer.
  assign full_slot = SLOT_W'(slot_cycles(half_code, half_short, desc.p));
  assign reduced_slot = SLOT_W'(slot_cycles(half_code, half_short, desc.reduced_p));
  assign full_latency = LATENCY_W'(engine_latency(32'(full_slot)));
  assign reduced_latency = LATENCY_W'(engine_latency(32'(reduced_slot)));
  assign half_slot = use_reduced ? reduced_slot : full_slot;
  assign half_latency = use_reduced ? reduced_latency : full_latency;

  // groups of sixteen lines, rounded up
  assign cross_lines = 9'(line_n(cross_code, cross_short));
  assign cross_groups = 5'((cross_lines + 9'(CFG.num_engines - 1)) >> $clog2(CFG.num_engines));

  logic [4:0] last_cycle;
  logic [4:0] last_step;
  logic [3:0] last_group;
  logic last_group_half;
  logic [LATENCY_W-1:0] line_latency;
  logic region_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cycle       <= '0;
      last_step        <= '0;
      last_group       <= '0;
      last_group_half  <= 1'b0;
      line_latency     <= '0;
      region_column    <= 1'b0;
      line_cfg         <= '0;
      read_ext_enable  <= 1'b0;
      read_ext_copy    <= 1'b0;
      write_ext_enable <= 1'b0;
      write_ext_copy   <= 1'b0;
    end else if (half_go) begin
      last_cycle              <= 5'(half_slot - 1'b1);
      last_step               <= 5'(line_words(half_code, half_short) - 1);
      last_group              <= 4'(cross_groups - 1'b1);
      last_group_half         <= cross_short[0];
      line_latency            <= half_latency;
      region_column           <= half_column;
      line_cfg.shortening     <= half_short;
      line_cfg.code           <= half_code;
      line_cfg.p              <= half_p;
      line_cfg.skip_en        <= desc.skip_en;
      line_cfg.skip_threshold <= desc.skip_threshold;
      line_cfg.alpha          <= desc.alpha_table[SCALE_W*half_count[2:0]+:SCALE_W];
      line_cfg.beta           <= desc.beta_table[SCALE_W*half_count[2:0]+:SCALE_W];
      line_cfg.first_half     <= half_count == '0;
      read_ext_enable         <= half_count != '0;
      read_ext_copy           <= !half_column;
      write_ext_enable        <= half_count != desc.max_half_iters - 1'b1;
      write_ext_copy          <= half_column;
    end
  end

  // block and half-iteration sequencing
  logic half_finished;
  logic read_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_state <= DECODE_IDLE;
      block_start  <= 1'b0;
      half_start   <= 1'b0;
      half_end     <= 1'b0;
      read_start   <= 1'b0;
      half_count   <= '0;
      reduced      <= 1'b0;
    end else begin
      block_start <= 1'b0;
      half_start  <= 1'b0;
      half_end    <= 1'b0;
      read_start  <= 1'b0;
      unique case (decode_state)
        DECODE_IDLE: begin
          if (block_begin) begin
            block_start  <= 1'b1;
            half_count   <= '0;
            reduced      <= 1'b0;
            decode_state <= DECODE_DECIDE;
          end
        end
        DECODE_DECIDE: begin
          if (block_complete) begin
            decode_state <= DECODE_IDLE;
          end else if (decision_valid && decision_stop) begin
            decode_state <= DECODE_FINISH;
          end else if (decision_valid) begin
            reduced      <= use_reduced;
            half_start   <= 1'b1;
            read_start   <= 1'b1;
            decode_state <= DECODE_RUN;
          end
        end
        DECODE_RUN: begin
          if (half_finished) begin
            half_end     <= 1'b1;
            decode_state <= DECODE_DECIDE;
          end
        end
        DECODE_FINISH: begin
          if (block_complete) begin
            decode_state <= DECODE_IDLE;
          end
        end
        default: begin
          decode_state <= DECODE_IDLE;
        end
      endcase
      if (half_end) begin
        half_count <= half_count + 1'b1;
      end
    end
  end

  assign half_index = half_count;

  // region reads, issued ahead of the engine intake by the array latency
  logic                          read_active;
  logic                          read_beat;
  logic                          read_first;
  logic [                   3:0] read_group;
  logic [                   4:0] read_step;
  logic                          read_last;
  logic                          read_half;
  logic [ARRAY_READ_LATENCY-1:0] start_delay;
  logic [ARRAY_READ_LATENCY-1:0] beat_delay;
  logic [ARRAY_READ_LATENCY-1:0] upper_start_delay;
  logic [ARRAY_READ_LATENCY-1:0] upper_beat_delay;

  vx_scheduler_slot_counter u_read_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (read_start),
      .last_cycle(last_cycle),
      .last_step (last_step),
      .last_group(last_group),
      .active    (read_active),
      .beat_valid(read_beat),
      .group     (read_group),
      .step      (read_step),
      .last_beat (read_last)
  );

  assign read_valid = read_beat;
  assign read_first = read_active && read_step == '0;
  assign read_half = last_group_half && read_group == last_group;
  assign read_region.column = region_column;
  assign read_region.group = read_group;
  assign read_region.step = read_step;

  // Engines 8 to 15 have their own delay line, which leaves them without a
  // line in the half-empty last group. Both halves stay driven by flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay       <= '0;
      beat_delay        <= '0;
      upper_start_delay <= '0;
      upper_beat_delay  <= '0;
    end else begin
      start_delay       <= {start_delay[ARRAY_READ_LATENCY-2:0], read_first};
      beat_delay        <= {beat_delay[ARRAY_READ_LATENCY-2:0], read_beat};
      upper_start_delay <= {upper_start_delay[ARRAY_READ_LATENCY-2:0], read_first && !read_half};
      upper_beat_delay  <= {upper_beat_delay[ARRAY_READ_LATENCY-2:0], read_beat && !read_half};
    end
  end

  assign line_start = {
    {(NUM_ENGINES / 2) {upper_start_delay[ARRAY_READ_LATENCY-1]}},
    {(NUM_ENGINES / 2) {start_delay[ARRAY_READ_LATENCY-1]}}
  };
  assign engine_in_valid = {
    {(NUM_ENGINES / 2) {upper_beat_delay[ARRAY_READ_LATENCY-1]}},
    {(NUM_ENGINES / 2) {beat_delay[ARRAY_READ_LATENCY-1]}}
  };

  // region writes, timed by the engine latency from the first line start
  logic                     write_start;
  logic                     write_wait;
  logic [    LATENCY_W-1:0] write_countdown;
  logic                     write_active;
  logic                     write_beat;
  logic [              3:0] write_group;
  logic [              4:0] write_step;
  logic                     write_last;
  logic                     writes_done;
  logic [GROUP_COUNT_W-1:0] report_count;

  assign write_start = write_wait && write_countdown == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait      <= 1'b0;
      write_countdown <= '0;
    end else if (read_start) begin
      write_wait      <= 1'b1;
      write_countdown <= LATENCY_W'(ARRAY_READ_LATENCY - 1) + line_latency;
    end else if (write_start) begin
      write_wait <= 1'b0;
    end else if (write_wait) begin
      write_countdown <= write_countdown - 1'b1;
    end
  end

  vx_scheduler_slot_counter u_write_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (write_start),
      .last_cycle(last_cycle),
      .last_step (last_step),
      .last_group(last_group),
      .active    (write_active),
      .beat_valid(write_beat),
      .group     (write_group),
      .step      (write_step),
      .last_beat (write_last)
  );

  assign write_valid = write_beat;
  assign write_region.column = region_column;
  assign write_region.group = write_group;
  assign write_region.step = write_step;

  // half-iteration end after the last write and the last group's reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_done  <= 1'b0;
      report_count <= '0;
    end else if (half_go) begin
      writes_done  <= 1'b0;
      report_count <= '0;
    end else begin
      if (write_last) begin
        writes_done <= 1'b1;
      end
      if (report_valid[0]) begin
        report_count <= report_count + 1'b1;
      end
    end
  end

  assign half_finished = decode_state == DECODE_RUN && writes_done
      && report_count == {1'b0, last_group} + 1'b1;

`ifndef SYNTHESIS
  // completion bound of a block, set by its iteration limit
  localparam int unsigned LONGEST_SLOT = MAX_N / LANES;
  localparam int unsigned HALF_BOUND = ARRAY_READ_LATENCY + (MAX_N / NUM_ENGINES - 1) * LONGEST_SLOT
      + engine_latency(
      LONGEST_SLOT
  ) + LONGEST_SLOT + 32;
  localparam int unsigned BLOCK_BOUND = 96;

  int unsigned block_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_cycles <= 0;
    end else if (block_begin) begin
      block_cycles <= 0;
    end else if (decode_state != DECODE_IDLE) begin
      block_cycles <= block_cycles + 1;
    end
  end

  a_block_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_state != DECODE_IDLE |-> block_cycles <= BLOCK_BOUND + HALF_BOUND * desc.max_half_iters)
  else
    $error(
        "vx_iteration_scheduler: block %h still decoding after %0d cycles", desc.tag, block_cycles
    );

  // ring handshakes
  a_load_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> load_state == BUFFER_FREE)
  else $error("vx_iteration_scheduler: load_start without a free buffer");

  a_load_done_when_loading :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> load_state == BUFFER_LOADING)
  else $error("vx_iteration_scheduler: load_done without a loading buffer");

  a_unload_done_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) unload_done |-> unload_ready)
  else $error("vx_iteration_scheduler: unload_done without a decoded buffer");

  a_unload_record_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_ready |-> unload_status == unload_record && unload_desc == unload_descriptor)
  else $error("vx_iteration_scheduler: unload record behind the unload buffer");

  a_unload_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_ready && !unload_done |=> unload_ready && $stable(
      unload_status
  ) && $stable(
      unload_desc
  ))
  else $error("vx_iteration_scheduler: unload record changed before unload_done");

  // ring invariants
  a_decode_buffer_copy :
  assert property (@(posedge clk) disable iff (!rst_n) decode_buffer_q == decode_pointer);

  a_one_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_state inside {BUFFER_FREE, BUFFER_LOADING}
      || load_pointer == unload_pointer)
  else $error("vx_iteration_scheduler: load pointer on a busy buffer");

  a_decode_behind_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_pointer_state inside {BUFFER_LOADED, BUFFER_DECODING}
      || decode_pointer == load_pointer)
  else $error("vx_iteration_scheduler: decode pointer passed the load pointer");

  a_unload_behind_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_state inside {BUFFER_DECODED, BUFFER_UNLOADING}
      || unload_pointer == decode_pointer)
  else $error("vx_iteration_scheduler: unload pointer passed the decode pointer");

  a_decoding_only_at_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decode_state != DECODE_IDLE) == (decode_pointer_state == BUFFER_DECODING))
  else $error("vx_iteration_scheduler: decode state and buffer state disagree");

  // controller handshake
  a_decision_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid |-> decode_state == DECODE_DECIDE)
  else $error("vx_iteration_scheduler: decision outside a decision wait");

  a_done_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) block_done |-> block_complete)
  else $error("vx_iteration_scheduler: block_done without a stop decision");

  a_half_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_start |-> half_count < desc.max_half_iters && half_count < HALF_ITER_W'(MAX_HALF_ITERS))
  else $error("vx_iteration_scheduler: half-iteration beyond the limit");

  a_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_complete |-> block_status.tag == desc.tag)
  else $error("vx_iteration_scheduler: status tag differs from the decoded block");

  // engine timing
  a_write_matches_engine :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid == engine_out_valid)
  else $error("vx_iteration_scheduler: region write not aligned with the engine output");

  // only the engines that were given a line report, and they report together
  logic [NUM_ENGINES-1:0] reporting;

  assign reporting = last_group_half && report_count == {1'b0, last_group} ?
      {{(NUM_ENGINES / 2) {1'b0}}, {(NUM_ENGINES / 2) {1'b1}}} : '1;

  a_reports_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid == '0 || report_valid == reporting)
  else $error("vx_iteration_scheduler: engine reports out of lockstep");

  a_idle_engines :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_half |-> ##ARRAY_READ_LATENCY
      engine_in_valid == {{(NUM_ENGINES / 2) {1'b0}}, {(NUM_ENGINES / 2) {1'b1}}})
  else $error("vx_iteration_scheduler: engine without a line in the last group given a beat");

  a_reports_in_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid[0] |-> decode_state == DECODE_RUN && report_count <= {1'b0, last_group})
  else $error("vx_iteration_scheduler: engine report outside a half-iteration");

  a_writes_follow_reads :
  assert property (@(posedge clk) disable iff (!rst_n) read_last |-> write_wait || write_active)
  else $error("vx_iteration_scheduler: last read without pending writes");

  a_no_read_write_overlap_between_halves :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !write_active && !write_wait)
  else $error("vx_iteration_scheduler: half-iteration started before the last write");
`endif

endmodule
