module vx_convergence_ctrl
  import vx_pkg::*;
#(
    parameter vx_cfg_t CFG = VX_CFG
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   block_start,
    input  load_info_t                             block_info,
    input  logic                                   half_start,
    input  logic         [   HALF_ITER_W-1:0]      half_index,
    input  logic                                   half_end,
    output logic                                   decision_valid,
    output logic                                   decision_stop,
    output logic                                   decision_reduced,
    output logic                                   block_done,
    output status_t                                block_status,
    input  logic         [   NUM_ENGINES-1:0]      report_valid,
    input  line_report_t [   NUM_ENGINES-1:0]      report,
    input  logic                                   write_valid,
    input  region_t                                write_region,
    input  engine_out_t  [   NUM_ENGINES-1:0]      write_data,
    input  logic         [   NUM_ENGINES-1:0][3:0] stage_enable,
    output logic         [ENABLE_COUNT_W-1:0]      enable_count
);

  localparam int unsigned NUM_GROUPS = MAX_N / NUM_ENGINES;
  localparam int unsigned GROUP_W = $clog2(NUM_GROUPS);
  localparam int unsigned MAP_COUNT_W = $clog2(MAX_N + 1);
  localparam int unsigned FAILING_W = MAP_COUNT_W + 1;
  localparam int unsigned CUBE_FAILING_W = LINE_COUNT_W + 2;
  localparam int unsigned EVALUATE_STEPS = 4;
  localparam int unsigned CUBE_PASS_CYCLES = MAX_FLAT_ROWS / NUM_BANKS + 16;

  if (CFG.num_engines != NUM_ENGINES) begin : g_engine_check
    $error(
        "vx_convergence_ctrl: configured for %0d engines, built for %0d",
        CFG.num_engines,
        NUM_ENGINES
    );
  end

  typedef enum logic [2:0] {
    CONTROL_IDLE,
    CONTROL_EVALUATE,
    CONTROL_RUN,
    CONTROL_SETTLE,
    CONTROL_DRAIN
  } control_state_e;

  localparam int unsigned WORDS_W = $clog2(MAX_N / LANES + 1);
  localparam int unsigned NUM_WORDS = MAX_N / LANES;

  function automatic logic [WORDS_W-1:0] line_word_count(code_e code, short_t shortening);
    return WORDS_W'(line_words(code, shortening));
  endfunction

  // positions below n', formed one word of eight lines at a time
  function automatic logic [MAX_N-1:0] line_mask(logic [WORDS_W-1:0] words);
    logic [MAX_N-1:0] mask;
    for (int w = 0; w < NUM_WORDS; w++) begin
      mask[LANES*w+:LANES] = {LANES{WORDS_W'(w) < words}};
    end
    return mask;
  endfunction

  control_state_e               control_state;

  // block start register
  // block_info is taken in the cycle after block_start, and the scheduler
  // holds it through the block.
  logic                         block_start_q;
  logic           [  MAX_N-1:0] load_row_mask;
  logic           [  MAX_N-1:0] load_col_mask;
  logic           [  MAX_N-1:0] overload_rows;
  logic           [  MAX_N-1:0] overload_cols;
  logic           [  MAX_N-1:0] load_dead_rows;
  logic           [WORDS_W-1:0] row_words;
  logic           [WORDS_W-1:0] col_words;
  logic                         row_only;
  logic                         depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_start_q <= 1'b0;
    end else begin
      block_start_q <= block_start;
    end
  end

  // The line lengths are taken one cycle early, in the cycle of block_start,
  // to keep the descriptor out of the path from block_info to the maps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_words <= '0;
      col_words <= '0;
      row_only  <= 1'b0;
      depth     <= 1'b0;
    end else if (block_start) begin
      row_words <= line_word_count(block_info.desc.row_code, block_info.desc.row_short);
      col_words <= line_word_count(block_info.desc.col_code, block_info.desc.col_short);
      row_only  <= block_info.desc.row_only;
      depth     <= block_info.desc.depth_en;
    end
  end

  // A row-only block is judged on its listed rows alone, and a listed row
  // that is dead fails even when it decodes, because an erased row decodes
  // to a codeword of its own choosing.
  assign load_row_mask  = line_mask(col_words) & (row_only ? block_info.desc.row_map : '1);
  assign load_col_mask  = row_only ? '0 : line_mask(row_words);
  assign overload_rows  = block_info.erasure_overload ? block_info.dead_rows : '0;
  assign overload_cols  = block_info.erasure_overload ? block_info.dead_cols : '0;
  assign load_dead_rows = row_only ? block_info.dead_rows : '0;

  // block settings
  tag_t                           block_tag;
  logic  [       HALF_ITER_W-1:0] max_half_iters;
  logic                           early_term_en;
  logic                           reduce_en;
  logic  [REDUCE_THRESHOLD_W-1:0] reduce_threshold;
  logic                           return_en;
  code_e                          row_code;
  code_e                          col_code;
  logic                           framing_error;
  logic                           erasure_overload;
  logic  [     BLOCK_COUNT_W-1:0] erasure_count;
  logic                           hint_framing;
  logic                           hint_mismatch;
  logic  [     BLOCK_COUNT_W-1:0] hinted_count;
  logic  [             MAX_N-1:0] dead_rows;
  logic  [             MAX_N-1:0] dead_cols;
  logic  [             MAX_N-1:0] row_mask;
  logic  [             MAX_N-1:0] col_mask;
  logic  [        NUM_GROUPS-1:0] row_groups;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_tag        <= '0;
      max_half_iters   <= '0;
      early_term_en    <= 1'b0;
      reduce_en        <= 1'b0;
      reduce_threshold <= '0;
      return_en        <= 1'b0;
      row_code         <= CODE_N64;
      col_code         <= CODE_N64;
      framing_error    <= 1'b0;
      erasure_overload <= 1'b0;
      erasure_count    <= '0;
      hint_framing     <= 1'b0;
      hint_mismatch    <= 1'b0;
      hinted_count     <= '0;
      dead_rows        <= '0;
      dead_cols        <= '0;
      row_mask         <= '0;
      col_mask         <= '0;
      row_groups       <= '0;
    end else if (block_start_q) begin
      block_tag        <= block_info.desc.tag;
      max_half_iters   <= block_info.desc.max_half_iters;
      early_term_en    <= block_info.desc.early_term_en;
      reduce_en        <= block_info.desc.reduce_en;
      reduce_threshold <= block_info.desc.reduce_threshold;
      return_en        <= block_info.desc.return_en;
      row_code         <= block_info.desc.row_code;
      col_code         <= block_info.desc.col_code;
      framing_error    <= block_info.framing_error;
      erasure_overload <= block_info.erasure_overload;
      erasure_count    <= block_info.erasure_count;
      hint_framing     <= block_info.hint_framing;
      hint_mismatch    <= block_info.hint_mismatch;
      hinted_count     <= block_info.hinted_count;
      dead_rows        <= block_info.dead_rows & load_row_mask;
      dead_cols        <= block_info.dead_cols & load_col_mask;
      row_mask         <= load_row_mask;
      col_mask         <= load_col_mask;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        row_groups[g] <= |load_row_mask[NUM_ENGINES*g+:NUM_ENGINES];
      end
    end
  end

  // half-iteration settings
  // The lines decoded in a half-iteration are as many as the positions of a
  // crossing line, so both share the group count and the half-empty last group.
  logic                    half_column;
  code_e                   cross_code;
  logic  [            3:0] cross_last_group;
  logic                    cross_last_half;
  logic  [    WORDS_W-1:0] cross_words;
  logic  [HALF_ITER_W-1:0] halves_run;
  dim_e                    next_dim;
  dim_e                    dimension;
  logic  [            1:0] plane_last_group;

  assign cross_words = half_index[0] ? row_words : col_words;
  assign next_dim = half_dim(half_index, depth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_column      <= 1'b0;
      cross_code       <= CODE_N64;
      cross_last_group <= '0;
      cross_last_half  <= 1'b0;
      dimension        <= DIM_ROW;
      plane_last_group <= '0;
    end else if (half_start) begin
      half_column      <= half_index[0];
      cross_code       <= half_index[0] ? row_code : col_code;
      cross_last_group <= 4'((cross_words - 1'b1) >> 1);
      cross_last_half  <= cross_words[0];
      dimension        <= next_dim;
      plane_last_group <= 2'(((next_dim == DIM_COLUMN ? row_words : col_words) - 1'b1) >> 1);
    end
  end

  // engine reports
  logic                            report_captured;
  logic        [  NUM_ENGINES-1:0] report_codeword;
  logic        [  NUM_ENGINES-1:0] report_present;
  logic        [      GROUP_W-1:0] report_group;
  logic        [BLOCK_COUNT_W-1:0] corrected_sum;
  logic                            report_busy;
  logic                            report_any;
  line_count_t                     report_fail_count;
  logic        [     MAX_3D_N-1:0] report_fail_map;
  logic        [   MAX_PLANES-1:0] report_fail_planes;

  assign report_any = report_valid != '0;

  vx_convergence_reports u_reports (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (block_start_q || half_start),
      .dimension      (dimension),
      .last_group     (plane_last_group),
      .report_valid   (report_valid),
      .report         (report),
      .report_captured(report_captured),
      .report_present (report_present),
      .report_codeword(report_codeword),
      .busy           (report_busy),
      .corrected_sum  (corrected_sum),
      .fail_count     (report_fail_count),
      .fail_map       (report_fail_map),
      .fail_planes    (report_fail_planes)
  );

  // syndromes of the crossing lines
  // A row-only block has no column to judge, so its decisions are not
  // accumulated and cross_valid is never taken.
  logic             syndrome_busy;
  logic [MAX_N-1:0] cross_valid;

  vx_convergence_syndrome u_syndrome (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (half_start),
      .accumulate  (!row_only),
      .cross_code  (cross_code),
      .last_group  (cross_last_group),
      .last_half   (cross_last_half),
      .write_valid (write_valid && !depth),
      .write_region(write_region),
      .write_data  (write_data),
      .busy        (syndrome_busy),
      .line_valid  (cross_valid)
  );

  // crossing lines of a 3D block
  logic                         cube_busy;
  line_count_t                  cube_row_count;
  line_count_t                  cube_col_count;
  line_count_t                  cube_depth_count;
  logic        [  MAX_3D_N-1:0] cube_row_map;
  logic        [  MAX_3D_N-1:0] cube_col_map;
  logic        [MAX_PLANES-1:0] cube_plane_map;

  vx_convergence_cube u_cube (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_start  (block_start),
      .row_code_in  (block_info.desc.row_code),
      .row_short    (block_info.desc.row_short),
      .col_code_in  (block_info.desc.col_code),
      .col_short    (block_info.desc.col_short),
      .depth_code_in(block_info.desc.depth_code),
      .depth_short  (block_info.desc.depth_short),
      .half_start   (half_start && depth),
      .start_dim    (next_dim),
      .half_end     (half_end && depth),
      .write_valid  (write_valid && depth),
      .write_region (write_region),
      .write_data   (write_data),
      .busy         (cube_busy),
      .row_count    (cube_row_count),
      .col_count    (cube_col_count),
      .depth_count  (cube_depth_count),
      .row_map      (cube_row_map),
      .col_map      (cube_col_map),
      .plane_map    (cube_plane_map)
  );

  // valid lines of the block
  logic [MAX_N-1:0] row_valid;
  logic [MAX_N-1:0] col_valid;
  logic             settled;

  assign settled = control_state == CONTROL_SETTLE && !syndrome_busy && !report_busy && !cube_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid    <= '0;
      col_valid    <= '0;
      report_group <= '0;
    end else if (block_start_q) begin
      row_valid    <= block_info.row_valid;
      col_valid    <= block_info.col_valid;
      report_group <= '0;
    end else if (half_start) begin
      report_group <= row_only ? lowest_line_group(row_groups) : '0;
    end else if (report_captured && !depth) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (report_group == GROUP_W'(g)) begin
          if (half_column) begin
            col_valid[NUM_ENGINES*g+:NUM_ENGINES] <= report_codeword & report_present;
          end else begin
            row_valid[NUM_ENGINES*g+:NUM_ENGINES] <= report_codeword & report_present;
          end
        end
      end
      report_group <= row_only ? next_line_group(row_groups, report_group) : report_group + 1'b1;
    end else if (settled) begin
      if (half_column) begin
        row_valid <= cross_valid;
      end else if (!row_only) begin
        col_valid <= cross_valid;
      end
    end
  end

  // failing lines and their counts
  logic [EVALUATE_STEPS-1:0] evaluate_step;
  logic [         MAX_N-1:0] fail_rows;
  logic [         MAX_N-1:0] fail_cols;
  logic [   MAP_COUNT_W-1:0] invalid_row_count;
  logic [   MAP_COUNT_W-1:0] invalid_col_count;
  logic [   MAP_COUNT_W-1:0] fail_row_count;
  logic [   MAP_COUNT_W-1:0] fail_col_count;

  vx_convergence_maps u_maps (
      .clk               (clk),
      .rst_n             (rst_n),
      .load              (block_start_q),
      .load_row_valid    (block_info.row_valid),
      .load_col_valid    (block_info.col_valid),
      .load_row_mask     (load_row_mask),
      .load_col_mask     (load_col_mask),
      .load_overload_rows(overload_rows),
      .load_overload_cols(overload_cols),
      .load_dead_rows    (load_dead_rows),
      .row_valid         (row_valid),
      .col_valid         (col_valid),
      .row_mask          (row_mask),
      .col_mask          (col_mask),
      .dead_rows         (dead_rows),
      .dead_cols         (dead_cols),
      .row_only          (row_only),
      .erasure_overload  (erasure_overload),
      .fail_rows         (fail_rows),
      .fail_cols         (fail_cols),
      .invalid_row_count (invalid_row_count),
      .invalid_col_count (invalid_col_count),
      .fail_row_count    (fail_row_count),
      .fail_col_count    (fail_col_count)
  );

  // failing lines of a 3D block, from the load or the last half-iteration
  logic        [CUBE_FAILING_W-1:0] cube_failing;
  line_count_t                      cube_status_rows;
  line_count_t                      cube_status_cols;
  line_count_t                      cube_status_depth;
  logic        [      MAX_3D_N-1:0] cube_status_row_map;
  logic        [      MAX_3D_N-1:0] cube_status_col_map;
  logic        [    MAX_PLANES-1:0] cube_status_planes;

  vx_convergence_cube_verdict u_verdict (
      .clk                  (clk),
      .rst_n                (rst_n),
      .load                 (block_start_q),
      .load_fail_rows       (block_info.fail_rows),
      .load_fail_cols       (block_info.fail_cols),
      .load_fail_depth      (block_info.fail_depth),
      .load_row_map         (MAX_3D_N'(~block_info.row_valid & load_row_mask)),
      .load_col_map         (MAX_3D_N'(~block_info.col_valid & load_col_mask)),
      .load_fail_planes     (block_info.fail_planes),
      .load_dead_row_count  (block_info.dead_row_count),
      .load_dead_col_count  (block_info.dead_col_count),
      .load_dead_depth_count(block_info.dead_depth_count),
      .load_dead_planes     (block_info.dead_planes),
      .settle               (settled && depth),
      .dimension            (dimension),
      .report_fail_count    (report_fail_count),
      .report_fail_map      (report_fail_map),
      .report_fail_planes   (report_fail_planes),
      .cross_row_count      (cube_row_count),
      .cross_col_count      (cube_col_count),
      .cross_depth_count    (cube_depth_count),
      .cross_row_map        (cube_row_map),
      .cross_col_map        (cube_col_map),
      .cross_plane_map      (cube_plane_map),
      .erasure_overload     (erasure_overload),
      .dead_row_map         (MAX_3D_N'(dead_rows)),
      .dead_col_map         (MAX_3D_N'(dead_cols)),
      .failing              (cube_failing),
      .status_row_count     (cube_status_rows),
      .status_col_count     (cube_status_cols),
      .status_depth_count   (cube_status_depth),
      .status_row_map       (cube_status_row_map),
      .status_col_map       (cube_status_col_map),
      .status_plane_map     (cube_status_planes)
  );

  // decision
  logic [FAILING_W-1:0] failing;
  logic                 converged;
  logic                 stop;
  logic                 reduce_now;
  logic                 reduced;
  logic                 evaluate_done;
  logic                 success;
  logic                 rows_valid;

  assign evaluate_done = evaluate_step[EVALUATE_STEPS-1];
  assign failing = FAILING_W'(invalid_row_count) + FAILING_W'(invalid_col_count);
  assign converged = depth ? cube_failing == '0 : failing == '0;
  assign success = converged && !erasure_overload && !row_only;
  assign rows_valid = converged && row_only;
  assign stop = (early_term_en && converged) || halves_run >= max_half_iters;
  assign reduce_now = halves_run != '0 && reduce_en && (depth
      ? cube_failing <= CUBE_FAILING_W'(reduce_threshold)
      : REDUCE_THRESHOLD_W'(failing) <= reduce_threshold);

  // enable counts
  logic [BLOCK_ENABLE_W-1:0] block_enable_count;
  logic                      engines_idle;

  vx_convergence_enable_counter u_enable_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .block_clear (block_start_q),
      .stage_enable(stage_enable),
      .enable_count(enable_count),
      .block_count (block_enable_count),
      .idle        (engines_idle)
  );

  // control sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_state    <= CONTROL_IDLE;
      evaluate_step    <= '0;
      halves_run       <= '0;
      reduced          <= 1'b0;
      decision_valid   <= 1'b0;
      decision_stop    <= 1'b0;
      decision_reduced <= 1'b0;
      block_done       <= 1'b0;
      block_status     <= '0;
    end else begin
      decision_valid <= 1'b0;
      block_done     <= 1'b0;
      evaluate_step  <= {evaluate_step[EVALUATE_STEPS-2:0], 1'b0};
      unique case (control_state)
        CONTROL_IDLE: begin
          if (block_start_q) begin
            halves_run    <= '0;
            reduced       <= 1'b0;
            evaluate_step <= 2;
            control_state <= CONTROL_EVALUATE;
          end
        end
        CONTROL_EVALUATE: begin
          if (evaluate_done) begin
            decision_valid   <= 1'b1;
            decision_stop    <= stop;
            decision_reduced <= reduced || reduce_now;
            reduced          <= reduced || reduce_now;
            if (stop) begin
              block_status.tag              <= block_tag;
              block_status.half_iters       <= halves_run;
              block_status.success          <= success;
              block_status.row_only         <= row_only;
              block_status.rows_valid       <= rows_valid;
              block_status.return_frame     <= return_en && !success;
              block_status.erasure_overload <= erasure_overload;
              block_status.framing_error    <= framing_error;
              block_status.erasure_count    <= erasure_count;
              block_status.hint_framing     <= hint_framing;
              block_status.hint_mismatch    <= hint_mismatch;
              block_status.hinted_count     <= hinted_count;
              block_status.corrected_bits   <= corrected_sum;
              block_status.fail_row_map     <= fail_rows;
              block_status.fail_col_map     <= fail_cols;
              block_status.fail_row_count   <= LINE_COUNT_W'(fail_row_count);
              block_status.fail_col_count   <= LINE_COUNT_W'(fail_col_count);
              block_status.fail_depth_count <= '0;
              block_status.fail_plane_map   <= '0;
              block_status.depth            <= depth;
              block_status.enable_cycles    <= '0;
              if (depth) begin
                block_status.fail_row_map     <= MAX_N'(cube_status_row_map);
                block_status.fail_col_map     <= MAX_N'(cube_status_col_map);
                block_status.fail_row_count   <= cube_status_rows;
                block_status.fail_col_count   <= cube_status_cols;
                block_status.fail_depth_count <= cube_status_depth;
                block_status.fail_plane_map   <= cube_status_planes;
              end
              control_state <= CONTROL_DRAIN;
            end else begin
              control_state <= CONTROL_RUN;
            end
          end
        end
        CONTROL_RUN: begin
          if (half_end) begin
            halves_run    <= half_index + 1'b1;
            control_state <= CONTROL_SETTLE;
          end
        end
        CONTROL_SETTLE: begin
          if (settled) begin
            evaluate_step <= 1;
            control_state <= CONTROL_EVALUATE;
          end
        end
        CONTROL_DRAIN: begin
          if (engines_idle) begin
            block_done                 <= 1'b1;
            block_status.enable_cycles <= block_enable_count;
            control_state              <= CONTROL_IDLE;
          end
        end
        default: begin
          control_state <= CONTROL_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // handshakes with the scheduler
  a_block_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start |-> control_state == CONTROL_IDLE)
  else $error("vx_convergence_ctrl: block_start while a block is decoded");

  a_block_info_held :
  assert property (@(posedge clk) disable iff (!rst_n) block_start_q |-> $stable(block_info))
  else $error("vx_convergence_ctrl: block_info changed in the cycle after block_start");

  a_half_start_after_go :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_start |-> control_state == CONTROL_RUN && half_index == halves_run)
  else $error("vx_convergence_ctrl: unexpected half_start for half-iteration %0d", half_index);

  a_half_end_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_end |-> control_state == CONTROL_RUN && half_index == halves_run)
  else $error("vx_convergence_ctrl: unexpected half_end");

  a_decision_after_block_start :
  assert property (@(posedge clk) disable iff (!rst_n) block_start |-> ##[1:8] decision_valid)
  else $error("vx_convergence_ctrl: no decision within 8 cycles of block_start");

  a_first_decision_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) block_start |-> ##5 decision_valid)
  else $error("vx_convergence_ctrl: first decision not five cycles after block_start");

  a_decision_after_half_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_end && !depth |-> ##[1:16] decision_valid)
  else $error("vx_convergence_ctrl: no decision within 16 cycles of half_end");

  // the pass over the crossing lines of a 3D block adds its cycles
  a_cube_decision_after_half_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_end && depth |-> ##[1:16+CUBE_PASS_CYCLES] decision_valid)
  else $error("vx_convergence_ctrl: no decision within the pass of a 3D half-iteration");

  a_done_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid && decision_stop |-> ##[1:64] block_done)
  else $error("vx_convergence_ctrl: block not done within 64 cycles of the stop decision");

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |=> !decision_valid)
  else $error("vx_convergence_ctrl: decision held for more than one cycle");

  a_writes_in_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid || report_any |-> control_state == CONTROL_RUN)
  else $error("vx_convergence_ctrl: write or report outside a half-iteration");

  // the engines of the lines inside the block report, which are engines 0
  // to 7 in a half-empty last group and those of the listed rows in a
  // row-only block
  logic [NUM_ENGINES-1:0] group_engines;
  logic [    WORDS_W-1:0] decoded_words;

  assign group_engines = half_column ? col_mask[NUM_ENGINES*report_group+:NUM_ENGINES]
      : row_mask[NUM_ENGINES*report_group+:NUM_ENGINES];
  assign decoded_words = half_column ? col_words : row_words;

  a_reports_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid == '0 || (depth ? report_valid == '1 || report_valid == 16'h00ff
      : report_valid == group_engines))
  else $error("vx_convergence_ctrl: engine reports out of lockstep");

  a_reports_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_any && !depth |-> report_group <= GROUP_W'(cross_last_group))
  else $error("vx_convergence_ctrl: report of a group past the block");

  a_writes_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !depth |-> write_region.column == half_column
      && write_region.group <= 5'(cross_last_group)
      && WORDS_W'(write_region.step) < decoded_words)
  else
    $error(
        "vx_convergence_ctrl: write of region (%0d, %0d) outside the block",
        write_region.group,
        write_region.step
    );

  a_shortening_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start_q |-> 32'(block_info.desc.row_short) <= short_max(
      block_info.desc.row_code
  ) && 32'(block_info.desc.col_short) <= short_max(
      block_info.desc.col_code
  ))
  else $error("vx_convergence_ctrl: shortening past n/16 of its code");

  // status
  a_success_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && block_status.success |->
      depth || ((row_valid | ~row_mask) == '1 && (col_valid | ~col_mask) == '1 && !erasure_overload))
  else $error("vx_convergence_ctrl: success with a failing line");

  a_cube_success_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && depth && block_status.success |-> cube_failing == '0 && !erasure_overload)
  else $error("vx_convergence_ctrl: success of a 3D block with a failing line");

  a_cube_dimension :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && depth |-> write_region.depth == (dimension == DIM_DEPTH)
      && write_region.column == (dimension == DIM_COLUMN))
  else $error("vx_convergence_ctrl: write of another dimension in a 3D half-iteration");

  a_iteration_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done |-> block_status.half_iters <= max_half_iters)
  else $error("vx_convergence_ctrl: more half-iterations than allowed");

  a_counts_match_maps :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && !depth |-> 32'(block_status.fail_row_count) == $countones(
      block_status.fail_row_map
  ) && 32'(block_status.fail_col_count) == $countones(
      block_status.fail_col_map
  ))
  else $error("vx_convergence_ctrl: failing counts differ from the maps");

  a_return_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done |-> block_status.return_frame == (return_en && !block_status.success))
  else $error("vx_convergence_ctrl: return frame bit against the return enable and success");

  a_hint_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done |-> block_status.hint_framing == block_info.hint_framing
      && block_status.hint_mismatch == block_info.hint_mismatch
      && block_status.hinted_count == block_info.hinted_count)
  else $error("vx_convergence_ctrl: hint fields of the status differ from the block's load");

  // row-only blocks
  a_row_only_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_start && row_only |-> half_index == '0 && max_half_iters == HALF_ITER_W'(1))
  else $error("vx_convergence_ctrl: half-iteration %0d of a row-only block", half_index);

  a_row_only_no_success :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && block_status.row_only |-> !block_status.success)
  else $error("vx_convergence_ctrl: success of row-only block %h", block_status.tag);

  a_row_only_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done |-> block_status.row_only == row_only
      && (!block_status.rows_valid || row_only))
  else $error("vx_convergence_ctrl: row-only flags of block %h", block_status.tag);

  a_rows_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && row_only |-> block_status.rows_valid == ((row_valid | ~row_mask) == '1
      && (dead_rows & row_mask) == '0))
  else
    $error("vx_convergence_ctrl: rows_valid of block %h against its listed rows", block_status.tag);

  a_row_only_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && row_only |-> block_status.fail_col_map == '0
      && block_status.fail_col_count == '0 && !block_status.erasure_overload
      && (block_status.fail_row_map & ~row_mask) == '0
      && (dead_rows & ~block_status.fail_row_map) == '0)
  else
    $error("vx_convergence_ctrl: column or dead-row fields of row-only block %h", block_status.tag);

  a_maps_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done |-> (block_status.fail_row_map & ~row_mask) == '0
      && (block_status.fail_col_map & ~col_mask) == '0)
  else $error("vx_convergence_ctrl: failing map bit past the block");

  // idle column accumulators of row-only blocks
  a_row_only_columns_unread :
  assert property (@(posedge clk) disable iff (!rst_n) row_only && !block_start_q |=> $stable(
      col_valid
  ))
  else $error("vx_convergence_ctrl: column syndromes taken in row-only block %h", block_tag);

  a_row_only_cube_idle :
  assert property (@(posedge clk) disable iff (!rst_n) row_only |-> !depth && !cube_busy)
  else $error("vx_convergence_ctrl: crossing-line stores busy in row-only block %h", block_tag);

  c_row_only_done_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      block_done && row_only && block_status.half_iters == HALF_ITER_W'(1)
      && col_valid == block_info.col_valid);
`endif

endmodule
