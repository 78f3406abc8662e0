module vx_control_success_3d_formal (
    input logic                                clk,
    input logic                                start_request,
    input logic                                half_start_request,
    input logic                                write_request,
    input logic                                report_request,
    input logic                                report_narrow,
    input logic                                end_request,
    input logic [vx_pkg::HALF_ITER_W-1:0]      max_half_iters,
    input logic                                early_term_en,
    input logic                                erasure_overload,
    input vx_pkg::line_count_t                 load_fail_rows,
    input vx_pkg::line_count_t                 load_fail_cols,
    input vx_pkg::line_count_t                 load_fail_depth,
    input logic [                   15:0]      codewords,
    input logic [                   15:0][3:0] stage_request
);

  import vx_pkg::*;

  localparam code_e CODE = CODE_N64;
  localparam short_t SHORT = 5'd4;
  localparam int unsigned N = line_n(CODE, SHORT);

  // A half-iteration of a legal 3D block has at most this many lines.
  localparam int unsigned MAX_LINES = MAX_FLAT_ROWS;
  localparam int unsigned LINES_W = $clog2(MAX_LINES + 1);

  // reset in the first cycle, as an edge in simulation
  logic rst_n;

  vx_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // scheduler side
  logic                                   block_start;
  load_info_t                             block_info;
  logic                                   half_start;
  logic         [   HALF_ITER_W-1:0]      half_index = '0;
  logic                                   half_end;
  logic                                   decision_valid;
  logic                                   decision_stop;
  logic                                   decision_reduced;
  logic                                   block_done;
  status_t                                block_status;
  logic         [   NUM_ENGINES-1:0]      report_valid;
  line_report_t [   NUM_ENGINES-1:0]      report;
  logic         [ENABLE_COUNT_W-1:0]      enable_count;
  logic         [   NUM_ENGINES-1:0][3:0] stage_enable;

  logic                                   idle = 1'b1;
  logic                                   go = 1'b0;
  logic                                   running = 1'b0;
  logic                                   started = 1'b0;
  logic         [       LINES_W-1:0]      lines_reported = '0;
  logic         [   NUM_ENGINES-1:0]      report_lines;
  logic                                   write_valid;
  region_t                                write_region;
  logic                                   writes_done;
  dim_e                                   dimension = DIM_ROW;

  // The controller takes block_info in the cycle after block_start, so the
  // harness holds it through the block as the scheduler does.
  logic                                   start_taken = 1'b0;
  logic         [   HALF_ITER_W-1:0]      held_limit = '0;
  logic                                   held_early = 1'b0;
  logic                                   held_overload = 1'b0;
  line_count_t                            held_rows = '0;
  line_count_t                            held_cols = '0;
  line_count_t                            held_depth = '0;

  always_ff @(posedge clk) begin
    start_taken <= block_start;
    if (block_start) begin
      held_limit    <= max_half_iters;
      held_early    <= early_term_en;
      held_overload <= erasure_overload;
      held_rows     <= load_fail_rows;
      held_cols     <= load_fail_cols;
      held_depth    <= load_fail_depth;
    end
  end

  assign block_start = rst_n && idle && start_request;
  assign half_start = rst_n && go && half_start_request;
  assign report_lines = report_narrow ? 16'h00ff : 16'hffff;
  assign report_valid = running && report_request
      && 32'(lines_reported) + 32'($countones(report_lines)) <= MAX_LINES ? report_lines : '0;
  assign half_end = running && end_request && report_valid == '0 && writes_done;

  always_comb begin
    block_info = '0;
    block_info.desc.row_code = CODE;
    block_info.desc.col_code = CODE;
    block_info.desc.depth_code = CODE;
    block_info.desc.row_short = SHORT;
    block_info.desc.col_short = SHORT;
    block_info.desc.depth_short = SHORT;
    block_info.desc.depth_en = 1'b1;
    block_info.desc.p = 3'd3;
    block_info.desc.reduced_p = 3'd3;
    block_info.desc.max_half_iters = block_start ? max_half_iters : held_limit;
    block_info.desc.early_term_en = block_start ? early_term_en : held_early;
    block_info.erasure_overload = block_start ? erasure_overload : held_overload;
    block_info.fail_rows = block_start ? load_fail_rows : held_rows;
    block_info.fail_cols = block_start ? load_fail_cols : held_cols;
    block_info.fail_depth = block_start ? load_fail_depth : held_depth;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      stage_enable[e] = running ? stage_request[e] : 4'h0;
      report[e] = '0;
      report[e].codeword = codewords[e];
    end
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      idle       <= 1'b0;
      half_index <= '0;
    end
    if (start_taken) begin
      started <= 1'b1;
    end
    if (block_done) begin
      idle <= 1'b1;
    end
    if (decision_valid) begin
      go <= !decision_stop;
    end else if (half_start) begin
      go <= 1'b0;
    end
    if (half_start) begin
      running        <= 1'b1;
      lines_reported <= '0;
    end
    if (report_valid != '0) begin
      lines_reported <= lines_reported + LINES_W'($countones(report_valid));
    end
    if (half_end) begin
      running    <= 1'b0;
      half_index <= half_index + 1'b1;
    end
  end

  // The crossing-line stores are cut out by the proof script, so their
  // busy flag, counts and maps are free in every cycle.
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
      .write_data      ('0),
      .stage_enable    (stage_enable),
      .enable_count    (enable_count)
  );

  // dimension of the half-iteration: rows, columns and depth lines in turn
  always_ff @(posedge clk) begin
    if (half_start) begin
      dimension <= dim_e'(32'(half_index) % 3);
    end
  end

  // writes of an n' = 32 cube in schedule order, with zero decisions
  // The stores see these writes in simulation, where they are not cut out, so
  // that their failing counts can reach zero there.
  logic [5:0] outer = '0;
  logic [4:0] middle = '0;
  logic [2:0] inner = '0;

  assign writes_done = 32'(outer) == (dimension == DIM_DEPTH ? N / 2 : N);
  assign write_valid = running && write_request && !writes_done;

  always_comb begin
    unique case (dimension)
      DIM_ROW: write_region = '{
          depth: 1'b0,
          column: 1'b0,
          plane: plane_t'(outer),
          group: middle,
          step: 5'(inner)
      };
      DIM_COLUMN: write_region = '{
          depth: 1'b0,
          column: 1'b1,
          plane: plane_t'(outer),
          group: middle,
          step: 5'(inner)
      };
      default: write_region = '{
          depth: 1'b1,
          column: 1'b0,
          plane: plane_t'(inner[1:0]),
          group: 5'(outer),
          step: 5'(middle)
      };
    endcase
  end

  always_ff @(posedge clk) begin
    if (half_start) begin
      outer  <= '0;
      middle <= '0;
      inner  <= '0;
    end else if (write_valid) begin
      inner <= inner == 3'(N / LANES - 1) ? '0 : inner + 1'b1;
      if (inner == 3'(N / LANES - 1)) begin
        if (dimension == DIM_DEPTH) begin
          middle <= middle == 5'(N / LANES - 1) ? '0 : middle + 1'b1;
          if (middle == 5'(N / LANES - 1)) begin
            outer <= outer + 1'b1;
          end
        end else begin
          middle <= middle == 5'(N / 16 - 1) ? '0 : middle + 1'b1;
          if (middle == 5'(N / 16 - 1)) begin
            outer <= outer + 1'b1;
          end
        end
      end
    end
  end

  // reports of the half-iteration and their way through the report unit
  logic [       2:0] report_pipe = '0;
  logic [LINES_W-1:0] failing_reported = '0;
  logic [NUM_ENGINES-1:0] report_fail;
  logic [NUM_ENGINES-1:0] captured_fail;
  logic               reports_drained;

  assign report_fail = report_valid & ~codewords;
  assign reports_drained = report_pipe == '0 && report_valid == '0;

  always_ff @(posedge clk) begin
    report_pipe <= {report_pipe[1:0], report_valid != '0};
    if (report_valid != '0) begin
      captured_fail <= report_fail;
    end
    if (start_taken || half_start) begin
      failing_reported <= '0;
    end else if (report_valid != '0) begin
      failing_reported <= failing_reported + LINES_W'($countones(report_fail));
    end
  end

  // The verdict is taken in the first cycle after half_end in which the
  // crossing-line stores and the report unit are idle.
  logic settling = 1'b0;
  logic verdict;

  assign verdict = settling && !u_convergence.cube_busy && reports_drained;

  always_ff @(posedge clk) begin
    if (half_end) begin
      settling <= 1'b1;
    end else if (verdict) begin
      settling <= 1'b0;
    end
  end

  // reference validity of each dimension, from the load counts and then
  // from each verdict: the reports for the dimension just decoded and the
  // failing counts of the stores for the other two
  logic rows_ok = 1'b1;
  logic cols_ok = 1'b1;
  logic depth_ok = 1'b1;
  logic overload = 1'b0;
  logic all_ok;
  logic all_ok_q = 1'b1;
  logic cross_rows_ok;
  logic cross_cols_ok;
  logic cross_depth_ok;
  logic reports_ok;

  assign all_ok = rows_ok && cols_ok && depth_ok;
  assign cross_rows_ok = u_convergence.cube_row_count == '0;
  assign cross_cols_ok = u_convergence.cube_col_count == '0;
  assign cross_depth_ok = u_convergence.cube_depth_count == '0;
  assign reports_ok = failing_reported == '0;

  always_ff @(posedge clk) begin
    all_ok_q <= all_ok;
    if (start_taken) begin
      rows_ok  <= held_rows == '0;
      cols_ok  <= held_cols == '0;
      depth_ok <= held_depth == '0;
      overload <= held_overload;
    end else if (verdict) begin
      rows_ok  <= dimension == DIM_ROW ? reports_ok : cross_rows_ok;
      cols_ok  <= dimension == DIM_COLUMN ? reports_ok : cross_cols_ok;
      depth_ok <= dimension == DIM_DEPTH ? reports_ok : cross_depth_ok;
    end
  end

  // controller state as seen by the invariants below
  typedef enum logic [2:0] {
    CONTROL_IDLE,
    CONTROL_EVALUATE,
    CONTROL_RUN,
    CONTROL_SETTLE,
    CONTROL_DRAIN
  } control_state_e;

  control_state_e control_state;
  logic           status_held;

  assign control_state = control_state_e'(u_convergence.control_state);
  assign status_held = control_state == CONTROL_DRAIN || control_state == CONTROL_IDLE;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (max_half_iters <= 4'(MAX_HALF_ITERS));

      // success only when the last verdict, or the load counts of a block
      // without a half-iteration, found every dimension valid
      if (block_done && block_status.success) begin
        assert (all_ok && !overload);
      end

      // the verdict takes its inputs in the stated cycle
      assert (u_convergence.u_verdict.settle == verdict);

      // invariants for the induction
      assert (!status_held || !u_convergence.block_status.success || (all_ok && !overload));
      assert ((control_state == CONTROL_IDLE) == (idle || block_done || start_taken));
      assert (u_convergence.block_start_q == start_taken);
      assert (!start_taken || (!idle && !block_done));
      assert (!go || (control_state == CONTROL_RUN && !running));
      assert (!decision_valid || ((control_state == CONTROL_RUN || control_state == CONTROL_DRAIN)
          && !go && !running));
      assert (!running || control_state == CONTROL_RUN);
      assert (control_state != CONTROL_RUN || go || running || decision_valid);
      assert ((control_state == CONTROL_SETTLE) == settling);
      assert (control_state == CONTROL_IDLE || u_convergence.halves_run == half_index);
      assert (u_convergence.depth == (started || start_taken));
      assert (started || (control_state == CONTROL_IDLE && !go && !running && !settling
          && !u_convergence.block_status.success));
      assert (!u_convergence.row_only);
      assert (u_convergence.erasure_overload == overload);
      assert (2'(dimension) != 2'd3);
      assert (!(running || settling) || u_convergence.dimension == dimension);
      assert (!u_convergence.syndrome_busy);
      assert (control_state == CONTROL_EVALUATE ? $countones(
          u_convergence.evaluate_step
      ) == 1 : u_convergence.evaluate_step == '0);
      assert ((u_convergence.u_verdict.cube_fail_rows == '0) == rows_ok);
      assert ((u_convergence.u_verdict.cube_fail_cols == '0) == cols_ok);
      assert ((u_convergence.u_verdict.cube_fail_depth == '0) == depth_ok);
      assert ((u_convergence.cube_failing == '0) == all_ok_q);
      if (control_state == CONTROL_EVALUATE && u_convergence.evaluate_step[3:2] != '0) begin
        assert (all_ok_q == all_ok);
      end

      // report unit
      assert (u_convergence.u_reports.report_captured == report_pipe[0]);
      assert (u_convergence.u_reports.partial_valid == report_pipe[1]);
      assert (u_convergence.u_reports.report_sum_valid == report_pipe[2]);
      assert (!report_pipe[0] || (u_convergence.u_reports.report_present
          & ~u_convergence.u_reports.report_codeword) == captured_fail);
      assert (32'(u_convergence.report_fail_count) + (report_pipe[0] ? $countones(
          captured_fail
      ) : 0) == 32'(failing_reported));
      assert (failing_reported <= lines_reported && 32'(lines_reported) <= MAX_LINES);
      assert (running || settling || report_pipe == '0);
      assert (!report_pipe[0] || running || settling);
    end
  end

`ifndef SYNTHESIS
  a_success_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && block_status.success |-> all_ok && !overload);

  a_verdict_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) u_convergence.u_verdict.settle == verdict);

  a_status_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_held && u_convergence.block_status.success |-> all_ok && !overload);
`endif

endmodule
