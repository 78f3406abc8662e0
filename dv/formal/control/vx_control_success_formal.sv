module vx_control_success_formal (
    input logic                                                clk,
    input logic                                                start_request,
    input logic                                                half_start_request,
    input logic                                                write_request,
    input logic                                                report_request,
    input logic                                                end_request,
    input logic                 [vx_pkg::HALF_ITER_W-1:0]      max_half_iters,
    input logic                                                early_term_en,
    input logic                                                erasure_overload,
    input logic                 [                   63:0]      load_rows,
    input logic                 [                   63:0]      load_cols,
    input vx_pkg::engine_out_t  [                   15:0]      write_data,
    input vx_pkg::line_report_t [                   15:0]      report,
    input logic                 [                   15:0][3:0] stage_enable
);

  import vx_pkg::*;

  localparam int unsigned N = 64;
  localparam int unsigned GROUPS = N / NUM_ENGINES;
  // Only the first two steps of every group are written. The other steps
  // would carry all-zero decisions, which leave the syndromes of lines 16 to
  // 63 at zero in the controller and in the reference alike.
  localparam int unsigned STEPS = 2;
  localparam int unsigned M = 6;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // scheduler side of the handshake
  logic                         block_start;
  load_info_t                   block_info;
  logic                         half_start;
  logic       [HALF_ITER_W-1:0] half_index = '0;
  logic                         half_end;
  logic                         decision_valid;
  logic                         decision_stop;
  logic                         decision_reduced;
  logic                         block_done;
  status_t                      block_status;
  logic       [           15:0] report_valid;
  logic                         write_valid;
  region_t                      write_region;
  logic       [           63:0] enable_count;

  logic                         idle = 1'b1;
  logic                         go = 1'b0;
  logic                         running = 1'b0;
  logic       [            2:0] write_group = '0;
  logic       [            3:0] write_step = '0;
  logic       [            2:0] report_count = '0;
  logic                         writes_done;

  assign writes_done = write_group == 3'(GROUPS);
  assign block_start = rst_n && idle && start_request && max_half_iters <= 4'd2;
  assign half_start = rst_n && go && half_start_request;
  assign write_valid = running && write_request && !writes_done;
  assign write_region = '{column: half_index[0], group: 4'(write_group), step: 5'(write_step)};
  assign report_valid = {16{running && report_request && 32'(report_count) < 32'(write_group)}};
  assign half_end = running && end_request && writes_done && report_count == 3'(GROUPS);

  always_comb begin
    block_info = '0;
    block_info.desc.row_code = CODE_N64;
    block_info.desc.col_code = CODE_N64;
    block_info.desc.max_half_iters = max_half_iters;
    block_info.desc.early_term_en = early_term_en;
    block_info.desc.p = 3'd3;
    block_info.desc.reduced_p = 3'd3;
    block_info.erasure_overload = erasure_overload;
    block_info.row_valid = MAX_N'(load_rows);
    block_info.col_valid = MAX_N'(load_cols);
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      idle       <= 1'b0;
      half_index <= '0;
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
    if (report_valid[0]) begin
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

  // reference validity, from the reports and from syndromes summed position by position
  typedef logic [N-1:0][M-1:0] element_table_t;

  function automatic element_table_t build_elements();
    element_table_t table_out;
    table_out = '0;
    for (int j = 0; j < N - 1; j++) begin
      table_out[j] = M'(pos_element(j, CODE_N64));
    end
    return table_out;
  endfunction

  localparam element_table_t ELEMENT = build_elements();

  logic [    N-1:0]        row_ok = '0;
  logic [    N-1:0]        col_ok = '0;
  logic [    N-1:0][M-1:0] cross_s1 = '0;
  logic [    N-1:0]        cross_parity = '0;
  logic [    N-1:0]        cross_ok;
  logic [LANES-1:0][M-1:0] term_s1;
  logic [LANES-1:0]        term_parity;
  logic                    overload = 1'b0;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      term_s1[k]     = '0;
      term_parity[k] = 1'b0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (write_data[e].decision[k]) begin
          term_s1[k]     = term_s1[k] ^ ELEMENT[NUM_ENGINES*write_group+e];
          term_parity[k] = !term_parity[k];
        end
      end
    end
    for (int line = 0; line < N; line++) begin
      cross_ok[line] = cross_s1[line] == '0 && !cross_parity[line];
    end
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      row_ok   <= load_rows;
      col_ok   <= load_cols;
      overload <= erasure_overload;
    end
    if (half_start) begin
      cross_s1     <= '0;
      cross_parity <= '0;
    end else if (write_valid) begin
      for (int k = 0; k < LANES; k++) begin
        cross_s1[LANES*write_step+k]     <= cross_s1[LANES*write_step+k] ^ term_s1[k];
        cross_parity[LANES*write_step+k] <= cross_parity[LANES*write_step+k] ^ term_parity[k];
      end
    end
    if (report_valid[0]) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (half_index[0]) begin
          col_ok[NUM_ENGINES*report_count+e] <= report[e].codeword;
        end else begin
          row_ok[NUM_ENGINES*report_count+e] <= report[e].codeword;
        end
      end
    end
    if (half_end) begin
      if (half_index[0]) begin
        row_ok <= cross_ok;
      end else begin
        col_ok <= cross_ok;
      end
    end
  end

  // success only when every row and column is a codeword
  // One decision per half-iteration is set at most, which keeps the syndrome
  // sums within reach of the solver.
  logic [NUM_ENGINES*LANES-1:0] written_bits;
  logic                         decision_set = 1'b0;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      written_bits[LANES*e+:LANES] = write_data[e].decision;
    end
  end

  always_ff @(posedge clk) begin
    if (half_start) begin
      decision_set <= 1'b0;
    end else if (write_valid && written_bits != '0) begin
      decision_set <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume ($countones(written_bits) <= 1);
      assume (!(decision_set && write_valid && written_bits != '0));
    end
    if (rst_n && block_done && block_status.success) begin
      assert (row_ok == '1 && col_ok == '1 && !overload);
    end
  end

endmodule
