module vx_iteration_scheduler
  import vx_pkg::*;
#(
    parameter vx_cfg_t CFG = VX_CFG
) (
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            load_ready,
    output logic          [            1:0] load_buffer,
    input  logic                            load_start,
    input  logic                            load_done,
    input  load_info_t                      load_info,
    output logic                            unload_ready,
    output logic          [            1:0] unload_buffer,
    output dec_desc_t                       unload_desc,
    output status_t                         unload_status,
    input  logic                            unload_done,
    output decode_shape_t                   decode_shape,
    output region_req_t                     read_req,
    output region_req_t                     write_req,
    output logic          [NUM_ENGINES-1:0] line_start,
    output half_cfg_t                       line_cfg,
    output logic          [NUM_ENGINES-1:0] engine_in_valid,
    input  logic                            engine_out_valid,
    input  logic          [NUM_ENGINES-1:0] report_valid,
    output logic                            block_start,
    output load_info_t                      block_info,
    output logic                            half_start,
    output logic          [HALF_ITER_W-1:0] half_index,
    output logic                            half_end,
    input  logic                            decision_valid,
    input  logic                            decision_stop,
    input  logic                            decision_reduced,
    input  logic                            block_done,
    input  status_t                         block_status,
    output region_req_t                     pass_req,
    output logic                            return_ready,
    input  logic                            return_done
);

  localparam int unsigned LATENCY_W = 8;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned MAJOR_W = PLANE_W;
  localparam int unsigned NUM_GROUPS = MAX_N / NUM_ENGINES;

  // array ports
  logic        [1:0] decode_buffer;
  logic              read_ext_enable;
  logic              read_ext_copy;
  logic              write_ext_enable;
  logic              write_ext_copy;
  ext_copies_t       read_ext_copies;
  ext_copies_t       write_ext_copies;
  logic              pass_valid;
  region_t           pass_region;
  logic        [1:0] pass_read_copy;

  typedef enum logic [2:0] {
    DECODE_IDLE,
    DECODE_DECIDE,
    DECODE_RUN,
    DECODE_FINISH,
    DECODE_PASS
  } decode_state_e;

  decode_state_e decode_state;
  logic          block_complete;
  logic          block_begin;
  logic          decode_done;
  logic          pass_go;
  logic          pass_finished;
  logic          decode_loaded;
  logic          decode_active;
  load_info_t    decode_info;

  // buffer ring
  vx_scheduler_ring u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_ready   (load_ready),
      .load_buffer  (load_buffer),
      .load_start   (load_start),
      .load_done    (load_done),
      .load_info    (load_info),
      .unload_ready (unload_ready),
      .unload_buffer(unload_buffer),
      .unload_desc  (unload_desc),
      .unload_status(unload_status),
      .unload_done  (unload_done),
      .return_ready (return_ready),
      .return_done  (return_done),
      .decode_buffer(decode_buffer),
      .decode_loaded(decode_loaded),
      .decode_active(decode_active),
      .decode_info  (decode_info),
      .block_begin  (block_begin),
      .decode_done  (decode_done),
      .block_status (block_status)
  );

  // block_start follows block_begin by a cycle, so the registered record is
  // already that of the new block when the controller takes it
  always_ff @(posedge clk) begin
    block_info <= decode_info;
  end

  assign decode_shape = '{
          depth_en: block_info.desc.depth_en,
          depth_code: block_info.desc.depth_code,
          depth_short: block_info.desc.depth_short,
          row_only: block_info.desc.row_only,
          buffer: decode_buffer,
          row_code: block_info.desc.row_code,
          row_short: block_info.desc.row_short,
          col_code: block_info.desc.col_code,
          col_short: block_info.desc.col_short
      };

  // a half-iteration reads and writes at most one extrinsic copy
  assign read_ext_copies = read_ext_enable ? ext_copies_t'(1) << read_ext_copy : '0;
  assign write_ext_copies = write_ext_enable ? ext_copies_t'(1) << write_ext_copy : '0;

  assign block_begin = decode_state == DECODE_IDLE && decode_loaded;
  assign block_complete = block_done
      && (decode_state == DECODE_FINISH
          || (decode_state == DECODE_DECIDE && decision_valid && decision_stop));

  // A block with a return frame keeps its buffer through the return pass
  assign pass_go = block_complete && block_status.return_frame;
  assign decode_done = (block_complete && !block_status.return_frame) || pass_finished;

  // settings of the next half-iteration
  // the fields that only the controller reads are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  dec_desc_t                   desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      MAX_N-1:0] line_map;
  logic      [ NUM_GROUPS-1:0] listed_groups;
  logic      [      GROUP_W:0] listed_count;
  logic                        reduced;
  logic                        use_reduced;
  dim_e                        half_dimension;
  dim_e                        next_dimension;
  code_e                       half_code;
  code_e                       cross_code;
  short_t                      half_short;
  short_t                      cross_short;
  logic      [        POS_W:0] cross_lines;
  logic      [      GROUP_W:0] cross_groups;
  logic      [    MAJOR_W-1:0] plane_last;
  logic      [    MAJOR_W-1:0] pair_last;
  logic      [    GROUP_W-1:0] half_last_group;
  logic      [    MAJOR_W-1:0] half_last_major;
  logic                        half_group_half;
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
  assign half_p = use_reduced ? desc.reduced_p : desc.p;

  // Dimensions run rows, columns, depth lines in turn, or rows and columns
  // alone in a 2D block. A register follows the cycle, to keep the count of
  // half-iterations out of the settings.
  always_comb begin
    unique case (half_dimension)
      DIM_COLUMN: next_dimension = desc.depth_en ? DIM_DEPTH : DIM_ROW;
      DIM_DEPTH: next_dimension = DIM_ROW;
      default: next_dimension = DIM_COLUMN;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_dimension <= DIM_ROW;
    end else if (block_begin) begin
      half_dimension <= DIM_ROW;
    end else if (half_end) begin
      half_dimension <= next_dimension;
    end
  end

  // code of the lines decoded and of the lines that cross them
  always_comb begin
    unique case (half_dimension)
      DIM_COLUMN: begin
        half_code   = desc.col_code;
        half_short  = desc.col_short;
        cross_code  = desc.row_code;
        cross_short = desc.row_short;
      end
      DIM_DEPTH: begin
        half_code   = desc.depth_code;
        half_short  = desc.depth_short;
        cross_code  = desc.row_code;
        cross_short = desc.row_short;
      end
      default: begin
        half_code   = desc.row_code;
        half_short  = desc.row_short;
        cross_code  = desc.col_code;
        cross_short = desc.col_short;
      end
    endcase
  end

  // Both slots are formed from the descriptor, and decision_reduced only
  // selects one of them, so the controller's port reaches the timing
  // registers through a multiplexer.
  assign full_slot = SLOT_W'(slot_cycles(half_code, half_short, desc.p));
  assign reduced_slot = SLOT_W'(slot_cycles(half_code, half_short, desc.reduced_p));
  assign full_latency = LATENCY_W'(engine_latency(32'(full_slot)));
  assign reduced_latency = LATENCY_W'(engine_latency(32'(reduced_slot)));
  assign half_slot = use_reduced ? reduced_slot : full_slot;
  assign half_latency = use_reduced ? reduced_latency : full_latency;

  // groups of sixteen lines of a plane, rounded up
  assign cross_lines = (POS_W + 1)'(line_n(cross_code, cross_short));
  assign cross_groups = (GROUP_W + 1)'((cross_lines + (POS_W + 1)'(CFG.num_engines - 1)) >> $clog2(
      CFG.num_engines
  ));

  // planes, and row pairs of a depth half-iteration
  assign plane_last = desc.depth_en ? MAJOR_W'(line_n(desc.depth_code, desc.depth_short) - 1) : '0;
  assign pair_last = MAJOR_W'((line_n(desc.col_code, desc.col_short) >> 1) - 1);

  // A row-only block decodes the listed rows alone, and only the groups that
  // hold one. The map has no row at or past n_c', so it also leaves out the
  // upper half of a half-empty last group.
  assign line_map = desc.row_only ? desc.row_map : '1;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_listed_group
    assign listed_groups[g] = |desc.row_map[NUM_ENGINES*g+:NUM_ENGINES];
  end

  assign listed_count = (GROUP_W + 1)'($countones(listed_groups));

  // Depth slots take a row pair and a word, with every engine busy. Row and
  // column slots take a group of a plane, half full at the end of every
  // plane when the crossing lines are an odd multiple of eight.
  always_comb begin
    if (half_dimension == DIM_DEPTH) begin
      half_last_group = GROUP_W'(line_words(desc.row_code, desc.row_short) - 1);
      half_last_major = pair_last;
      half_group_half = 1'b0;
    end else if (desc.row_only) begin
      half_last_group = GROUP_W'(listed_count - 1'b1);
      half_last_major = '0;
      half_group_half = 1'b0;
    end else begin
      half_last_group = GROUP_W'(cross_groups - 1'b1);
      half_last_major = plane_last;
      half_group_half = cross_short[0];
    end
  end

  logic [   STEP_W-1:0] last_cycle;
  logic [   STEP_W-1:0] last_step;
  logic [  GROUP_W-1:0] last_group;
  logic [  MAJOR_W-1:0] last_major;
  logic                 last_group_half;
  logic [LATENCY_W-1:0] line_latency;
  dim_e                 region_dim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cycle       <= '0;
      last_step        <= '0;
      last_group       <= '0;
      last_major       <= '0;
      last_group_half  <= 1'b0;
      line_latency     <= '0;
      region_dim       <= DIM_ROW;
      line_cfg         <= '0;
      read_ext_enable  <= 1'b0;
      read_ext_copy    <= 1'b0;
      write_ext_enable <= 1'b0;
      write_ext_copy   <= 1'b0;
    end else if (half_go) begin
      last_cycle              <= STEP_W'(half_slot - 1'b1);
      last_step               <= STEP_W'(line_words(half_code, half_short) - 1);
      last_group              <= half_last_group;
      last_major              <= half_last_major;
      last_group_half         <= half_group_half;
      line_latency            <= half_latency;
      region_dim              <= half_dimension;
      line_cfg.shortening     <= half_short;
      line_cfg.code           <= half_code;
      line_cfg.p              <= half_p;
      line_cfg.skip_en        <= desc.skip_en;
      line_cfg.skip_threshold <= desc.skip_threshold;
      line_cfg.alpha          <= desc.alpha_table[SCALE_W*half_count[2:0]+:SCALE_W];
      line_cfg.beta           <= desc.beta_table[SCALE_W*half_count[2:0]+:SCALE_W];
      line_cfg.first_half     <= half_count == '0;
      read_ext_enable         <= half_count != '0;
      read_ext_copy           <= !half_count[0];
      write_ext_enable        <= desc.return_en || half_count != desc.max_half_iters - 1'b1;
      write_ext_copy          <= half_count[0];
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
            decode_state <= pass_go ? DECODE_PASS : DECODE_IDLE;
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
            decode_state <= pass_go ? DECODE_PASS : DECODE_IDLE;
          end
        end
        DECODE_PASS: begin
          if (pass_finished) begin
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

  // return pass, one row region per cycle over every plane of the block
  logic [            STEP_W-1:0] pass_last_step;
  logic [           GROUP_W-1:0] pass_last_group;
  logic [           MAJOR_W-1:0] pass_last_plane;
  logic                          pass_active;
  logic [           MAJOR_W-1:0] pass_plane;
  logic [           GROUP_W-1:0] pass_group;
  logic [            STEP_W-1:0] pass_step;
  logic                          pass_last;
  logic [ARRAY_PASS_LATENCY-1:0] pass_landing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_last_step  <= '0;
      pass_last_group <= '0;
      pass_last_plane <= '0;
    end else if (block_start) begin
      pass_last_step <= STEP_W'(line_words(desc.row_code, desc.row_short) - 1);
      pass_last_group <= GROUP_W'(((line_n(
          desc.col_code, desc.col_short
      ) + CFG.num_engines - 1) >> $clog2(
          CFG.num_engines
      )) - 1);
      pass_last_plane <= plane_last;
    end
  end

  vx_scheduler_slot_counter #(
      .STEP_W (STEP_W),
      .GROUP_W(GROUP_W),
      .MAJOR_W(MAJOR_W)
  ) u_pass_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (pass_go),
      .last_cycle(pass_last_step),
      .last_step (pass_last_step),
      .last_group(pass_last_group),
      .last_major(pass_last_plane),
      .active    (pass_active),
      .beat_valid(pass_valid),
      .major     (pass_plane),
      .group     (pass_group),
      .step      (pass_step),
      .last_beat (pass_last)
  );

  assign pass_region.depth  = 1'b0;
  assign pass_region.column = 1'b0;
  assign pass_region.plane  = plane_t'(pass_plane);
  assign pass_region.group  = 5'(pass_group);
  assign pass_region.step   = pass_step;

  // Copy c holds the extrinsics of the last half-iteration of its dimension
  // once that dimension has run. The buffer is released only when the write
  // of the last request has landed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_read_copy <= '0;
      pass_landing   <= '0;
    end else begin
      if (pass_go) begin
        pass_read_copy <= {half_count >= HALF_ITER_W'(2), half_count != '0};
      end
      pass_landing <= {pass_landing[ARRAY_PASS_LATENCY-2:0], pass_last};
    end
  end

  assign pass_finished = pass_landing[ARRAY_PASS_LATENCY-1];

  assign pass_req = '{
          valid: pass_valid,
          region: pass_region,
          ext_copies: pass_read_copy,
          lines: '1
      };

  // region reads and writes of the half-iteration
  logic lines_done;
  logic lines_busy;

  vx_scheduler_regions #(
      .LATENCY_W(LATENCY_W),
      .STEP_W   (STEP_W),
      .GROUP_W  (GROUP_W),
      .MAJOR_W  (MAJOR_W)
  ) u_regions (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_start      (read_start),
      .half_go         (half_go),
      .last_cycle      (last_cycle),
      .last_step       (last_step),
      .last_group      (last_group),
      .last_major      (last_major),
      .last_group_half (last_group_half),
      .line_latency    (line_latency),
      .region_dim      (region_dim),
      .line_map        (line_map),
      .read_ext_copies (read_ext_copies),
      .write_ext_copies(write_ext_copies),
      .read_req        (read_req),
      .line_start      (line_start),
      .engine_in_valid (engine_in_valid),
      .engine_out_valid(engine_out_valid),
      .report_valid    (report_valid),
      .write_req       (write_req),
      .lines_done      (lines_done),
      .busy            (lines_busy)
  );

  assign half_finished = decode_state == DECODE_RUN && lines_done;

`ifndef SYNTHESIS
  // completion bound of a block, set by its iteration limit
  // A 3D half-iteration has fewer than 256 slots, of at most 2^5 cycles
  // because no 3D line is longer than 64.
  localparam int unsigned LONGEST_SLOT = MAX_N / LANES;
  localparam int unsigned HALF_BOUND = ARRAY_READ_LATENCY + (MAX_N / NUM_ENGINES - 1) * LONGEST_SLOT
      + engine_latency(
      LONGEST_SLOT
  ) + LONGEST_SLOT + 32;
  localparam int unsigned SLOTS_3D = (MAX_3D_N / 2) * (MAX_3D_N / LANES);
  localparam int unsigned LONGEST_SLOT_3D = 1 << MAX_LRP;
  localparam int unsigned HALF_BOUND_3D = ARRAY_READ_LATENCY + (SLOTS_3D - 1) * LONGEST_SLOT_3D
      + engine_latency(
      LONGEST_SLOT_3D
  ) + LONGEST_SLOT_3D + 32;
  localparam int unsigned BLOCK_BOUND = 96;
  localparam int unsigned PASS_BOUND = (MAX_N / NUM_ENGINES) * (MAX_N / LANES) + ARRAY_PASS_LATENCY + 2;
  localparam int unsigned PASS_BOUND_3D = MAX_PLANES * (MAX_3D_N / NUM_ENGINES) * (MAX_3D_N / LANES)
      + ARRAY_PASS_LATENCY + 2;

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
      decode_state != DECODE_IDLE |-> block_cycles <= BLOCK_BOUND
      + (desc.depth_en ? HALF_BOUND_3D : HALF_BOUND) * desc.max_half_iters
      + (desc.return_en ? (desc.depth_en ? PASS_BOUND_3D : PASS_BOUND) : 0))
  else
    $error(
        "vx_iteration_scheduler: block %h still decoding after %0d cycles", desc.tag, block_cycles
    );

  // ring
  a_decoding_only_at_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decode_state != DECODE_IDLE) == decode_active)
  else $error("vx_iteration_scheduler: decode state and buffer state disagree");

  // return pass
  logic        half_running;
  logic        block_ended;
  int unsigned pass_requests;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_running  <= 1'b0;
      block_ended   <= 1'b0;
      pass_requests <= 0;
    end else begin
      if (half_start) begin
        half_running <= 1'b1;
      end else if (half_end) begin
        half_running <= 1'b0;
      end
      if (block_start) begin
        block_ended <= 1'b0;
      end else if (block_done) begin
        block_ended <= 1'b1;
      end
      if (pass_go) begin
        pass_requests <= 0;
      end else if (pass_valid) begin
        pass_requests <= pass_requests + 1;
      end
    end
  end

  // R12: the LLR store is written by the pass only after decoding has ended
  a_pass_after_decoding :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid |-> decode_state == DECODE_PASS && block_ended && !half_running && !lines_busy)
  else
    $error("vx_iteration_scheduler: return pass of block %h before its decoding ended", desc.tag);

  a_pass_lands_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid |=> ($stable(
      decode_buffer
  ) && decode_active) [* ARRAY_PASS_LATENCY])
  else $error("vx_iteration_scheduler: buffer released before the last pass write landed");

  a_pass_only_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_go |-> desc.return_en && !block_status.success)
  else $error("vx_iteration_scheduler: return pass of a block without a frame");

  a_pass_covers_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_finished |-> pass_requests
      == (32'(pass_last_plane) + 1) * (32'(pass_last_group) + 1) * (32'(pass_last_step) + 1))
  else $error("vx_iteration_scheduler: return pass of %0d requests", pass_requests);

  a_no_lines_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_state == DECODE_PASS |-> line_start == '0 && engine_in_valid == '0 && !read_req.valid
      && !write_req.valid && !lines_busy)
  else $error("vx_iteration_scheduler: engine line during the return pass");

  a_pass_in_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_active || pass_landing != '0 |-> decode_state == DECODE_PASS)
  else $error("vx_iteration_scheduler: return pass outside the pass state");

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
  a_reports_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid[0] |-> decode_state == DECODE_RUN)
  else $error("vx_iteration_scheduler: engine report outside a half-iteration");

  a_lines_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) lines_busy |-> decode_state == DECODE_RUN)
  else $error("vx_iteration_scheduler: region access outside a half-iteration");

  // dimensions
  a_half_dimension :
  assert property (@(posedge clk) disable iff (!rst_n) half_start |-> region_dim == half_dim(
      half_count, desc.depth_en
  ))
  else
    $error(
        "vx_iteration_scheduler: half-iteration %0d decodes dimension %0d", half_count, region_dim
    );

  a_depth_only_3d :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_state != DECODE_IDLE && !desc.depth_en
      |-> (!read_req.valid || !read_req.region.depth && read_req.region.plane == '0)
      && (!write_req.valid || !write_req.region.depth && write_req.region.plane == '0)
      && (!pass_valid || pass_region.plane == '0))
  else $error("vx_iteration_scheduler: plane or depth region in a 2D block");

  a_row_only_2d :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_state != DECODE_IDLE && desc.row_only |-> !desc.depth_en)
  else $error("vx_iteration_scheduler: row-only block %h with a depth code", desc.tag);

  // row-only blocks
  // Engine e of a row region of group g requests the banks of row 16g+e alone.
  logic [NUM_ENGINES-1:0] listed_read;
  logic [NUM_ENGINES-1:0] listed_write;
  logic [ NUM_GROUPS-1:0] groups_read;

  assign listed_read  = desc.row_map[NUM_ENGINES*read_req.region.group+:NUM_ENGINES];
  assign listed_write = desc.row_map[NUM_ENGINES*write_req.region.group+:NUM_ENGINES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_read <= '0;
    end else if (half_start) begin
      groups_read <= '0;
    end else if (read_req.valid && read_req.region.step == '0) begin
      groups_read[read_req.region.group[3:0]] <= 1'b1;
    end
  end

  a_row_only_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_start && desc.row_only |-> half_count == '0 && desc.max_half_iters == HALF_ITER_W'(1))
  else
    $error("vx_iteration_scheduler: half-iteration %0d of row-only block %h", half_count, desc.tag);

  a_row_only_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req.valid && desc.row_only |-> !read_req.region.column && (read_req.lines & ~listed_read) == '0)
  else
    $error(
        "vx_iteration_scheduler: read of group %0d requests a bank of an unlisted row",
        read_req.region.group
    );

  a_row_only_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_req.valid && desc.row_only |-> !write_req.region.column && (write_req.lines & ~listed_write) == '0)
  else
    $error(
        "vx_iteration_scheduler: write of group %0d requests a bank of an unlisted row",
        write_req.region.group
    );

  a_row_only_all_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_req.valid && desc.row_only |-> read_req.lines == listed_read)
      and (write_req.valid && desc.row_only |-> write_req.lines == listed_write))
  else $error("vx_iteration_scheduler: listed row of a visited group left out");

  a_row_only_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req.valid && read_req.region.step == '0 && desc.row_only |-> listed_groups[read_req.region.group[3:0]]
      && (groups_read >> read_req.region.group) == '0)
  else $error("vx_iteration_scheduler: row group %0d visited out of order", read_req.region.group);

  a_row_only_groups_visited :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_end && desc.row_only |-> groups_read == listed_groups)
  else
    $error("vx_iteration_scheduler: row groups %b visited, %b listed", groups_read, listed_groups);
`endif

endmodule
