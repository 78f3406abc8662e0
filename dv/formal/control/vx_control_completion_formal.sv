module vx_control_completion_formal #(
    parameter int SLACK = 0
) (
    input logic                           clk,
    input logic                           load_start_request,
    input logic                           load_done_request,
    input logic                           unload_done_request,
    input logic [vx_pkg::HALF_ITER_W-1:0] max_half_iters,
    input logic                           early_term_en,
    input logic                           decide_request,
    input logic                           stop_request,
    input logic                           reduce_request,
    input logic                           done_request
);

  import vx_pkg::*;

  // bounds for 64 x 64 blocks at p = 3, from block_start to block_done
  localparam int unsigned SLOT = 8;
  localparam int unsigned BEATS = 8;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned ANSWER_CYCLES = 12;
  localparam int unsigned DECISION_CYCLES = ANSWER_CYCLES + 2;
  localparam int unsigned HALF_CYCLES = 4 + ARRAY_READ_LATENCY + (GROUPS - 1) * SLOT
      + engine_latency(
      SLOT
  ) + BEATS + 4;
  localparam int unsigned BOUND_ZERO = 2 * DECISION_CYCLES;
  localparam int unsigned BOUND_ONE = 3 * DECISION_CYCLES + HALF_CYCLES + SLACK;
  localparam int unsigned TIMER_W = 9;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic                         load_ready;
  logic       [            1:0] load_buffer;
  logic                         load_start;
  logic                         load_done;
  load_info_t                   load_info;
  logic                         unload_ready;
  logic       [            1:0] unload_buffer;
  dec_desc_t                    unload_desc;
  status_t                      unload_status;
  logic                         unload_done;
  logic       [            1:0] decode_buffer;
  code_e                        decode_row_code;
  logic                         read_valid;
  region_t                      read_region;
  logic                         read_ext_enable;
  logic                         read_ext_copy;
  logic                         write_valid;
  region_t                      write_region;
  logic                         write_ext_enable;
  logic                         write_ext_copy;
  logic                         line_start;
  half_cfg_t                    line_cfg;
  logic                         engine_in_valid;
  logic       [           15:0] report_valid;
  logic                         block_start;
  load_info_t                   block_info;
  logic                         half_start;
  logic       [HALF_ITER_W-1:0] half_index;
  logic                         half_end;
  logic                         decision_valid;
  logic                         decision_stop;
  logic                         decision_reduced;
  logic                         block_done;
  status_t                      block_status;

  // input unit with free timing
  logic                         loading = 1'b0;

  assign load_start = rst_n && load_start_request && load_ready && !loading;
  assign load_done  = rst_n && load_done_request && loading;

  always_comb begin
    load_info = '0;
    load_info.desc.row_code = CODE_N64;
    load_info.desc.col_code = CODE_N64;
    load_info.desc.p = 3'd3;
    load_info.desc.reduced_p = 3'd3;
    load_info.desc.max_half_iters = max_half_iters;
    load_info.desc.early_term_en = early_term_en;
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      loading <= 1'b1;
    end
    if (load_done) begin
      loading <= 1'b0;
    end
  end

  // abstract engines: output with the region write, report after the last beat of a line
  logic reported = 1'b0;

  always_ff @(posedge clk) begin
    reported <= write_valid && write_region.step == 5'(BEATS - 1);
  end

  assign report_valid = {16{reported}};

  assign unload_done  = rst_n && unload_done_request && unload_ready;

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
      .decode_buffer   (decode_buffer),
      .decode_row_code (decode_row_code),
      .read_valid      (read_valid),
      .read_region     (read_region),
      .read_ext_enable (read_ext_enable),
      .read_ext_copy   (read_ext_copy),
      .write_valid     (write_valid),
      .write_region    (write_region),
      .write_ext_enable(write_ext_enable),
      .write_ext_copy  (write_ext_copy),
      .line_start      (line_start),
      .line_cfg        (line_cfg),
      .engine_in_valid (engine_in_valid),
      .engine_out_valid(write_valid),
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
      .block_status    (block_status)
  );

  // abstract controller that answers within its latency bound
  logic                   deciding = 1'b0;
  logic                   finishing = 1'b0;
  logic [            3:0] wait_cycles = '0;
  logic [HALF_ITER_W-1:0] halves_run = '0;
  logic                   answer_due;

  assign answer_due = decide_request || wait_cycles == 4'(ANSWER_CYCLES);
  assign decision_valid = deciding && answer_due;
  assign decision_stop = stop_request || halves_run >= block_info.desc.max_half_iters;
  assign decision_reduced = reduce_request;
  assign block_done = finishing && (done_request || wait_cycles == 4'(ANSWER_CYCLES));

  always_comb begin
    block_status = '0;
    block_status.tag = block_info.desc.tag;
    block_status.half_iters = halves_run;
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      halves_run <= '0;
    end else if (half_end) begin
      halves_run <= halves_run + 1'b1;
    end
    if (block_start || half_end || (decision_valid && decision_stop)) begin
      wait_cycles <= '0;
    end else if (deciding || finishing) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
    if (block_start || half_end) begin
      deciding <= 1'b1;
    end else if (decision_valid) begin
      deciding <= 1'b0;
    end
    if (decision_valid && decision_stop) begin
      finishing <= 1'b1;
    end else if (block_done) begin
      finishing <= 1'b0;
    end
  end

  // cycles since the block entered decoding
  logic               decoding = 1'b0;
  logic [TIMER_W-1:0] timer = '0;
  logic [TIMER_W-1:0] bound;

  assign bound = block_info.desc.max_half_iters == '0 ? TIMER_W'(BOUND_ZERO) : TIMER_W'(BOUND_ONE);

  always_ff @(posedge clk) begin
    if (block_start) begin
      decoding <= 1'b1;
      timer    <= '0;
    end else if (block_done) begin
      decoding <= 1'b0;
    end else if (decoding && timer != '1) begin
      timer <= timer + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (max_half_iters <= 4'd1);
      if (decoding) begin
        assert (timer <= bound);
      end
      if (block_done) begin
        assert (block_status.half_iters <= block_info.desc.max_half_iters);
      end
    end
  end

endmodule
