module vx_control_success_formal (
    input logic                                clk,
    input logic                                start_request,
    input logic                                half_start_request,
    input logic                                write_request,
    input logic                                report_request,
    input logic                                end_request,
    input logic [vx_pkg::HALF_ITER_W-1:0]      max_half_iters,
    input logic                                early_term_en,
    input logic                                erasure_overload,
    input logic                                row_only,
    input logic [                   63:0]      row_map,
    input logic [                   63:0]      dead_rows,
    input logic [                   63:0]      load_rows,
    input logic [                   63:0]      load_cols,
    input logic [                   15:0][7:0] decisions,
    input logic [                   15:0]      codewords,
    input logic [                   15:0][3:0] stage_request
);

  import vx_pkg::*;

  localparam code_e CODE = CODE_N64;
  localparam int unsigned N = code_n(CODE);
  localparam int unsigned M = code_m(CODE);
  localparam int unsigned GROUPS = N / NUM_ENGINES;
  localparam int unsigned NUM_GROUPS = MAX_N / NUM_ENGINES;
  localparam int unsigned STEPS = N / LANES;
  localparam int unsigned ORDER = (1 << M) - 1;

  // reset in the first cycle, as an edge in simulation
  logic rst_n;

  vx_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // scheduler side, regions written in schedule order with free timing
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
  logic                                   write_valid;
  region_t                                write_region;
  engine_out_t  [   NUM_ENGINES-1:0]      write_data;
  logic         [ENABLE_COUNT_W-1:0]      enable_count;
  logic         [   NUM_ENGINES-1:0][3:0] stage_enable;

  logic                                   idle = 1'b1;
  logic                                   go = 1'b0;
  logic                                   running = 1'b0;
  logic                                   started = 1'b0;
  logic                                   halved = 1'b0;
  logic                                   column = 1'b0;
  logic         [               2:0]      write_group = '0;
  logic         [               3:0]      write_step = '0;
  logic         [               2:0]      report_count = '0;
  logic                                   writes_done;
  logic         [               3:0]      write_visit;
  logic         [               3:0]      report_visit;
  logic         [   NUM_ENGINES-1:0]      report_lines;

  // The controller takes block_info in the cycle after block_start, so the
  // harness holds it through the block as the scheduler does.
  logic                                   start_taken = 1'b0;
  logic         [   HALF_ITER_W-1:0]      held_limit = '0;
  logic                                   held_early = 1'b0;
  logic                                   held_overload = 1'b0;
  logic                                   held_row_only = 1'b0;
  logic         [              63:0]      held_map = '0;
  logic         [              63:0]      held_dead = '0;
  logic         [              63:0]      held_rows = '0;
  logic         [              63:0]      held_cols = '0;
  logic         [   HALF_ITER_W-1:0]      info_limit;
  logic                                   info_early;
  logic                                   info_overload;
  logic                                   info_row_only;
  logic         [              63:0]      info_map;
  logic         [              63:0]      info_dead;
  logic         [              63:0]      info_rows;
  logic         [              63:0]      info_cols;

  assign info_limit = block_start ? max_half_iters : held_limit;
  assign info_early = block_start ? early_term_en : held_early;
  assign info_overload = block_start ? erasure_overload : held_overload;
  assign info_row_only = block_start ? row_only : held_row_only;
  assign info_map = block_start ? row_map : held_map;
  assign info_dead = block_start ? dead_rows : held_dead;
  assign info_rows = block_start ? load_rows : held_rows;
  assign info_cols = block_start ? load_cols : held_cols;

  always_ff @(posedge clk) begin
    start_taken <= block_start;
    if (block_start) begin
      held_limit    <= max_half_iters;
      held_early    <= early_term_en;
      held_overload <= erasure_overload;
      held_row_only <= row_only;
      held_map      <= row_map;
      held_dead     <= dead_rows;
      held_rows     <= load_rows;
      held_cols     <= load_cols;
    end
  end

  // A row-only block visits only the groups that hold a listed row, in
  // slots that follow each other, and only the engines of listed rows take
  // a line and report. The slot counts write_group and report_count stand
  // for these groups.
  logic [GROUPS-1:0] held_groups;
  logic [       2:0] slots;

  function automatic logic [NUM_ENGINES-1:0] group_lines(int unsigned group);
    if (group >= GROUPS) begin
      return '0;
    end
    return held_row_only ? held_map[NUM_ENGINES*group+:NUM_ENGINES] : '1;
  endfunction

  // group of slot k, and one past the last visited group when k is the slot count
  function automatic logic [3:0] slot_group(logic [2:0] slot);
    logic [3:0] group;
    int unsigned seen;
    group = '0;
    seen  = 0;
    for (int g = 0; g < GROUPS; g++) begin
      if (held_groups[g]) begin
        if (seen == 32'(slot)) begin
          group = 4'(g);
        end
        seen++;
        if (seen == 32'(slot)) begin
          group = 4'(g + 1);
        end
      end
    end
    return group;
  endfunction

  for (genvar g = 0; g < GROUPS; g++) begin : g_held_group
    assign held_groups[g] = |group_lines(g);
  end

  assign slots = 3'($countones(held_groups));
  assign write_visit = slot_group(write_group);
  assign report_visit = slot_group(report_count);
  assign report_lines = group_lines(32'(report_visit));

  assign writes_done = write_group == slots;
  assign block_start = rst_n && idle && start_request;
  assign half_start = rst_n && go && half_start_request;
  assign write_valid = running && write_request && !writes_done;
  assign write_region = '{
          depth: 1'b0,
          column: column,
          plane: '0,
          group: write_visit,
          step: 5'(write_step)
      };
  assign report_valid = running && report_request && report_count < write_group ? report_lines : '0;
  assign half_end = running && end_request && writes_done && report_count == slots;

  always_comb begin
    block_info = '0;
    block_info.desc.row_code = CODE;
    block_info.desc.col_code = CODE;
    block_info.desc.max_half_iters = info_limit;
    block_info.desc.early_term_en = info_early;
    block_info.desc.p = 3'd3;
    block_info.desc.reduced_p = 3'd3;
    block_info.desc.row_only = info_row_only;
    block_info.desc.row_map = MAX_N'(info_map);
    block_info.erasure_overload = info_overload;
    block_info.dead_rows = MAX_N'(info_dead);
    block_info.row_valid = MAX_N'(info_rows);
    block_info.col_valid = MAX_N'(info_cols);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      stage_enable[e] = running ? stage_request[e] : 4'h0;
      report[e] = '0;
      report[e].codeword = codewords[e];
      write_data[e] = '0;
      write_data[e].decision = decisions[e];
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
      running      <= 1'b1;
      halved       <= 1'b1;
      column       <= half_index[0];
      write_group  <= '0;
      write_step   <= '0;
      report_count <= '0;
    end
    if (write_valid) begin
      write_step <= (write_step == 4'(STEPS - 1)) ? '0 : write_step + 1'b1;
      if (write_step == 4'(STEPS - 1)) begin
        write_group <= write_group + 1'b1;
      end
    end
    if (report_valid != '0) begin
      report_count <= report_count + 1'b1;
    end
    if (half_end) begin
      running    <= 1'b0;
      half_index <= half_index + 1'b1;
    end
  end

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

  // reference syndromes, summed position by position
  typedef logic [N-1:0][M-1:0] element_table_t;

  function automatic element_table_t build_elements();
    element_table_t table_out;
    table_out = '0;
    for (int j = 0; j < N - 1; j++) begin
      table_out[j] = M'(pos_element(j, CODE, '0));
    end
    return table_out;
  endfunction

  localparam element_table_t ELEMENT = build_elements();

  logic                    sum_valid = 1'b0;
  logic                    sum_last;
  logic [      2:0]        sum_group;
  logic [      3:0]        sum_step;
  logic [     15:0][  7:0] sum_bits;
  logic                    term_valid = 1'b0;
  logic [      3:0]        term_step;
  logic [LANES-1:0][M-1:0] term_s1;
  logic [LANES-1:0]        term_parity;
  logic [LANES-1:0][M-1:0] next_s1;
  logic [LANES-1:0]        next_parity;
  logic [    N-1:0][M-1:0] cross_s1 = '0;
  logic [    N-1:0]        cross_parity = '0;
  logic [    N-1:0]        cross_ok;
  logic [      2:0]        added_group = '0;
  logic [      3:0]        added_step = '0;

  // The sums follow the slots, and the extension position is that of the
  // last group. In a row-only block a slot can hold a later group, whose
  // columns the controller does not count, and the sums then stand for the
  // controller's own.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      next_s1[k]     = '0;
      next_parity[k] = 1'b0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (sum_bits[e][k]) begin
          if (!(sum_last && e == NUM_ENGINES - 1)) begin
            next_s1[k] = next_s1[k] ^ ELEMENT[NUM_ENGINES*sum_group+e];
          end
          next_parity[k] = !next_parity[k];
        end
      end
    end
    for (int line = 0; line < N; line++) begin
      cross_ok[line] = cross_s1[line] == '0 && !cross_parity[line];
    end
  end

  always_ff @(posedge clk) begin
    sum_valid  <= write_valid;
    term_valid <= sum_valid;
    if (write_valid) begin
      sum_last  <= write_visit == 4'(GROUPS - 1);
      sum_group <= write_group;
      sum_step  <= write_step;
      sum_bits  <= decisions;
    end
    if (sum_valid) begin
      term_step   <= sum_step;
      term_s1     <= next_s1;
      term_parity <= next_parity;
    end
    if (half_start) begin
      cross_s1     <= '0;
      cross_parity <= '0;
      added_group  <= '0;
      added_step   <= '0;
    end else if (term_valid) begin
      for (int k = 0; k < LANES; k++) begin
        cross_s1[LANES*term_step+k]     <= cross_s1[LANES*term_step+k] ^ term_s1[k];
        cross_parity[LANES*term_step+k] <= cross_parity[LANES*term_step+k] ^ term_parity[k];
      end
      added_step <= (added_step == 4'(STEPS - 1)) ? '0 : added_step + 1'b1;
      if (added_step == 4'(STEPS - 1)) begin
        added_group <= added_group + 1'b1;
      end
    end
  end

  // reference validity of every row and column
  // The decoded dimension takes the engine reports and the other dimension
  // the syndromes, once the last write has been summed after half_end. A
  // group that is not visited keeps its lines, and an engine without a line
  // counts as an invalid line.
  logic [N-1:0] row_ok = '0;
  logic [N-1:0] col_ok = '0;
  logic [N-1:0] row_before = '0;
  logic [N-1:0] col_before = '0;
  logic [N-1:0] half_report = '0;
  logic         overload = 1'b0;
  logic         block_row_only = 1'b0;
  logic [N-1:0] block_map = '0;
  logic [N-1:0] block_dead = '0;
  logic         commit_due = 1'b0;
  logic         commit;

  assign commit = commit_due && !sum_valid && !term_valid;

  always_ff @(posedge clk) begin
    if (start_taken) begin
      row_ok         <= held_rows;
      col_ok         <= held_cols;
      overload       <= held_overload;
      block_row_only <= held_row_only;
      block_map      <= held_map;
      block_dead     <= held_dead;
    end
    if (half_start) begin
      row_before  <= row_ok;
      col_before  <= col_ok;
      half_report <= half_index[0] ? col_ok : row_ok;
    end else if (report_valid != '0) begin
      half_report[NUM_ENGINES*report_visit+:NUM_ENGINES] <= codewords & report_valid;
    end
    if (half_end) begin
      commit_due <= 1'b1;
    end else if (commit) begin
      commit_due <= 1'b0;
    end
    if (commit) begin
      if (column) begin
        row_ok <= cross_ok;
        col_ok <= half_report;
      end else begin
        row_ok <= half_report;
        if (!block_row_only) begin
          col_ok <= cross_ok;
        end
      end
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

  control_state_e         control_state;
  logic           [N-1:0] dut_rows;
  logic           [N-1:0] dut_cols;
  logic           [N-1:0] decoded_expected;
  logic           [N-1:0] dut_decoded;
  logic           [N-1:0] dut_crossing;
  logic           [N-1:0] crossing_before;
  logic           [N-1:0] decoded_before;
  logic                   in_half;
  logic                   after_half;

  assign control_state = control_state_e'(u_convergence.control_state);
  assign dut_rows = u_convergence.row_valid[N-1:0];
  assign dut_cols = u_convergence.col_valid[N-1:0];
  assign dut_decoded = column ? dut_cols : dut_rows;
  assign dut_crossing = column ? dut_rows : dut_cols;
  assign decoded_before = column ? col_before : row_before;
  assign crossing_before = column ? row_before : col_before;
  assign in_half = control_state == CONTROL_RUN && running;
  assign after_half = control_state == CONTROL_SETTLE;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if (32'(g) < 32'(u_convergence.report_group)) begin
        decoded_expected[NUM_ENGINES*g+:NUM_ENGINES] = half_report[NUM_ENGINES*g+:NUM_ENGINES];
      end else begin
        decoded_expected[NUM_ENGINES*g+:NUM_ENGINES] = decoded_before[NUM_ENGINES*g+:NUM_ENGINES];
      end
    end
  end

  // The controller sums a line by Horner's rule, so after some groups its sum
  // is the reference sum times alpha^(16 groups). The weights undo that.
  typedef logic [GROUPS:0][7:0] weight_table_t;

  function automatic weight_table_t build_weights();
    weight_table_t table_out;
    for (int g = 0; g <= GROUPS; g++) begin
      table_out[g] = gf_alpha_pow((ORDER - (NUM_ENGINES * g) % ORDER) % ORDER, M);
    end
    return table_out;
  endfunction

  localparam weight_table_t WEIGHT = build_weights();

  logic [STEPS-1:0][LANES-1:0] syndrome_match;
  logic [      5:0]            written;
  logic [      5:0]            added;

  assign written = 6'(STEPS * 32'(write_group) + 32'(write_step));
  assign added   = 6'(STEPS * 32'(added_group) + 32'(added_step));

  always_comb begin
    for (int s = 0; s < STEPS; s++) begin
      for (int k = 0; k < LANES; k++) begin
        logic [2:0] groups;
        groups = added_group + ((4'(s) < added_step) ? 3'd1 : 3'd0);
        syndrome_match[s][k] = cross_s1[LANES*s+k] ==
            M'(gf_mul(u_convergence.u_syndrome.accum_s1[s][k], WEIGHT[groups], M)) &&
            u_convergence.u_syndrome.accum_s1[s][k][7:M] == '0 &&
            cross_parity[LANES*s+k] == u_convergence.u_syndrome.accum_parity[s][k];
      end
    end
  end

  // groups of the controller's row mask, which pick its reported groups
  logic [NUM_GROUPS-1:0] mask_groups;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_mask_group
    assign mask_groups[g] = |u_convergence.row_mask[NUM_ENGINES*g+:NUM_ENGINES];
  end

  // the listed rows of a row-only block are all codewords and none is dead
  logic listed_valid;

  assign listed_valid = (row_ok | ~block_map) == '1 && (block_dead & block_map) == '0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (max_half_iters <= 4'(MAX_HALF_ITERS));

      // A row-only block has at most one half-iteration, at least one listed
      // row and no erasure overload, as the register block and the input
      // unit give it.
      if (block_start && row_only) begin
        assume (max_half_iters <= 4'd1 && row_map != '0 && !erasure_overload);
      end

      // success only when every row and column is a codeword, and never for
      // a row-only block
      if (block_done && block_status.success) begin
        assert (!block_row_only && row_ok == '1 && col_ok == '1 && !overload);
      end

      // rows_valid only for a row-only block whose listed rows are valid
      if (block_done && block_status.rows_valid) begin
        assert (block_row_only && listed_valid);
      end

      // invariants for the induction
      assert (!(control_state == CONTROL_DRAIN || control_state == CONTROL_IDLE)
          || !u_convergence.block_status.success
          || (!block_row_only && row_ok == '1 && col_ok == '1 && !overload));
      assert (!(control_state == CONTROL_DRAIN || control_state == CONTROL_IDLE)
          || !u_convergence.block_status.rows_valid || (block_row_only && listed_valid));
      assert ((control_state == CONTROL_IDLE) == (idle || block_done || start_taken));
      assert (u_convergence.block_start_q == start_taken);
      assert (!start_taken || (!idle && !block_done));
      assert (!go || (control_state == CONTROL_RUN && !running));
      assert (!decision_valid || ((control_state == CONTROL_RUN || control_state == CONTROL_DRAIN)
          && !go && !running));
      assert (!running || control_state == CONTROL_RUN);
      assert (control_state != CONTROL_RUN || go || running || decision_valid);
      assert (control_state == CONTROL_IDLE || u_convergence.halves_run == half_index);
      assert (u_convergence.half_column == column);
      assert (u_convergence.erasure_overload == overload);
      assert (u_convergence.row_code == CODE && u_convergence.col_code == CODE);
      assert (u_convergence.cross_code == CODE);
      assert (u_convergence.u_syndrome.lane_field == {LANES{2'(CODE)}});
      assert (started || (control_state == CONTROL_IDLE && !u_convergence.block_status.success
          && !u_convergence.block_status.rows_valid));
      assert (u_convergence.row_only == held_row_only);
      assert (start_taken || (held_row_only == block_row_only && held_map == block_map
          && held_dead == block_dead));
      assert (u_convergence.row_mask
          == (started ? MAX_N'(block_row_only ? block_map : {N{1'b1}}) : '0));
      assert (u_convergence.col_mask == (started && !block_row_only ? MAX_N'({N{1'b1}}) : '0));
      assert (u_convergence.dead_rows == (MAX_N'(block_dead) & u_convergence.row_mask));
      assert (u_convergence.row_groups == mask_groups);
      assert (u_convergence.row_words == ((started || start_taken) ? 6'(STEPS) : '0));
      assert (u_convergence.col_words == ((started || start_taken) ? 6'(STEPS) : '0));
      assert (!u_convergence.cross_last_half);
      assert (!halved || u_convergence.cross_last_group == 4'(GROUPS - 1));
      assert (halved || !(running || after_half));
      assert (control_state == CONTROL_EVALUATE ? $countones(
          u_convergence.evaluate_step
      ) == 1 : u_convergence.evaluate_step == '0);
      assert (u_convergence.u_syndrome.capture_valid == sum_valid);
      assert (u_convergence.u_syndrome.term_valid == term_valid);
      // a row-only block holds the column accumulators
      assert (u_convergence.u_syndrome.capture_accumulate == (sum_valid && !block_row_only));
      assert (u_convergence.u_syndrome.term_accumulate == (term_valid && !block_row_only));
      // a row-only block runs its row half-iteration alone
      assert (!block_row_only || (u_convergence.max_half_iters <= 4'd1 && half_index <= 4'd1));
      assert (!block_row_only || !go || half_index == '0);
      assert (!block_row_only || !running || half_index == '0);
      assert (!block_row_only || !(in_half || after_half) || !column);
      assert (write_group <= 3'(GROUPS) && write_step < 4'(STEPS) && (!writes_done || write_step == '0));
      assert (running || write_step == '0);
      assert (!(in_half || after_half) || write_group <= slots);
      assert (added_group <= 3'(GROUPS) && added_step < 4'(STEPS)
          && (added_group != 3'(GROUPS) || added_step == '0));
      assert (report_count <= write_group);
      if (control_state == CONTROL_EVALUATE && u_convergence.evaluate_step != 4'd1) begin
        assert (u_convergence.u_maps.invalid_rows == ((~u_convergence.row_valid & u_convergence.row_mask)
            | (u_convergence.row_only ? u_convergence.dead_rows : '0)));
        assert (u_convergence.u_maps.invalid_cols == (~u_convergence.col_valid & u_convergence.col_mask));
      end
      if (control_state == CONTROL_EVALUATE && u_convergence.evaluate_step[3:2] != '0) begin
        assert ((u_convergence.u_maps.u_invalid_row_count.chunk_count == '0)
            == (u_convergence.u_maps.invalid_rows == '0));
        assert ((u_convergence.u_maps.u_invalid_col_count.chunk_count == '0)
            == (u_convergence.u_maps.invalid_cols == '0));
      end
      if (control_state == CONTROL_EVALUATE && u_convergence.evaluate_step[3]) begin
        assert ((u_convergence.invalid_row_count == '0)
            == (u_convergence.u_maps.u_invalid_row_count.chunk_count == '0));
        assert ((u_convergence.invalid_col_count == '0)
            == (u_convergence.u_maps.u_invalid_col_count.chunk_count == '0));
      end
      if (sum_valid && !block_row_only) begin
        assert (u_convergence.u_syndrome.capture_step == 5'(sum_step));
        assert (u_convergence.u_syndrome.capture_last == sum_last);
        assert (u_convergence.u_syndrome.capture_bits == sum_bits);
      end
      if (term_valid && !block_row_only) begin
        assert (u_convergence.u_syndrome.term_step == 5'(term_step));
        assert (term_parity == u_convergence.u_syndrome.term_parity);
        for (int k = 0; k < LANES; k++) begin
          assert (u_convergence.u_syndrome.term_s1[k][7:M] == '0);
          assert (term_s1[k] == M'(gf_mul(
              u_convergence.u_syndrome.term_s1[k], WEIGHT[added_group+1'b1], M
          )));
        end
      end
      // every block of this harness is 2D, which keeps the 3D stores idle
      assert (!u_convergence.depth);
      if (in_half || after_half) begin
        assert (written == added + 6'(sum_valid) + 6'(term_valid));
        assert (!term_valid || term_step == added_step);
        assert (!sum_valid || 6'(STEPS * 32'(sum_group) + 32'(sum_step)) == added + 6'(term_valid));
        assert (block_row_only || syndrome_match == '1);
        assert (u_convergence.report_group == slot_group(
            report_count - 3'(u_convergence.report_captured)
        ));
        assert (!u_convergence.report_captured
            || (u_convergence.report_codeword & u_convergence.report_present)
            == half_report[NUM_ENGINES*u_convergence.report_group[1:0]+:NUM_ENGINES]);
        assert (!u_convergence.report_captured || u_convergence.report_present == group_lines(
            32'(u_convergence.report_group)
        ));
        assert (dut_decoded == decoded_expected);
        assert (dut_crossing == crossing_before);
        for (int g = 0; g < GROUPS; g++) begin
          if (32'(g) > 32'(u_convergence.report_group)
              || (32'(g) == 32'(u_convergence.report_group) && !u_convergence.report_captured)) begin
            assert (half_report[NUM_ENGINES*g+:NUM_ENGINES]
                == decoded_before[NUM_ENGINES*g+:NUM_ENGINES]);
          end
        end
      end
      if (in_half) begin
        assert (!commit_due && row_ok == row_before && col_ok == col_before);
      end
      if (after_half) begin
        assert (writes_done && report_count == slots);
        assert (commit_due || (!sum_valid && !term_valid));
        assert (commit_due || row_ok == (column ? cross_ok : half_report));
        assert (commit_due || col_ok == (column ? half_report : block_row_only ? col_before : cross_ok));
      end
      if (!in_half && !after_half) begin
        assert (!commit_due && !sum_valid && !term_valid);
        assert (dut_rows == row_ok && dut_cols == col_ok);
      end
    end
  end

`ifndef SYNTHESIS
  a_success_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && block_status.success |->
      !block_row_only && row_ok == '1 && col_ok == '1 && !overload);

  a_rows_valid_only_when_listed_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && block_status.rows_valid |-> block_row_only && listed_valid);

  a_status_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (control_state == CONTROL_DRAIN || control_state == CONTROL_IDLE)
      && u_convergence.block_status.success |->
      !block_row_only && row_ok == '1 && col_ok == '1 && !overload);

  a_syndromes_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_half || after_half) && !block_row_only |-> syndrome_match == '1);

  a_maps_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_half && !after_half |-> dut_rows == row_ok && dut_cols == col_ok);
`endif

endmodule
