module vx_return_unit #(
    parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          return_ready,
    input  logic              [                   1:0]                    unload_buffer,
    // only the codes, shortenings and interleave shape the frame
    /* verilator lint_off UNUSEDSIGNAL */
    input  vx_pkg::dec_desc_t                                             unload_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                          return_done,
    output vx_pkg::line_req_t                                             array_return_req,
    input  logic              [ vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] array_return_data,
    output logic                                                          m_ret_tvalid,
    input  logic                                                          m_ret_tready,
    output logic              [vx_pkg::AXIS_RET_W-1:0]                    m_ret_tdata,
    output logic                                                          m_ret_tuser,
    output logic                                                          m_ret_tlast
);

  import vx_pkg::*;

  localparam int unsigned BEAT_W = 4;
  localparam int unsigned ROWS_W = POS_W + 1;
  localparam int unsigned PLANES_W = PLANE_W + 1;
  localparam int unsigned PIPE_STAGES = ARRAY_RETURN_LATENCY + 1;

  // A read reaches the fifo PIPE_STAGES + 1 cycles after its issue. The fifo
  // has room for the reads in flight, the beat on the output and the read
  // being issued, so the frame streams at one beat a cycle while
  // m_ret_tready is high.
  localparam int unsigned DEPTH = PIPE_STAGES + 3;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned INFLIGHT_W = $clog2(PIPE_STAGES + 2);
  localparam int unsigned CREDIT_W = LEVEL_W + 1;

  if (CFG.max_n != MAX_N) begin : g_size_check
    $error("vx_return_unit: configured line length %0d differs from MAX_N", CFG.max_n);
  end

  if (AXIS_RET_W != NUM_BANKS * IN_LANE_W) begin : g_width_check
    $error(
        "vx_return_unit: return beat of %0d bits does not hold %0d lanes", AXIS_RET_W, NUM_BANKS
    );
  end

  typedef enum logic [2:0] {
    RETURN_IDLE,
    RETURN_SETUP,
    RETURN_READ,
    RETURN_DRAIN,
    RETURN_RELEASE
  } return_state_e;

  typedef struct packed {
    logic first;
    logic last;
  } token_t;

  typedef struct packed {
    logic [NUM_BANKS-1:0][LLR_W-1:0] llr;
    logic first;
    logic last;
  } ret_beat_t;

  return_state_e state_q;
  logic [1:0] buffer_q;
  code_e row_code_q;
  short_t row_short_q;
  code_e col_code_q;
  short_t col_short_q;
  logic [ROWS_W-1:0] rows_q;
  logic [PLANES_W-1:0] planes_q;
  line_count_t lines_q;
  pos_t stride_q;
  logic [PLANE_STEP_W-1:0] stride_planes_q;
  flat_row_t flat_stride_q;
  flat_row_t last_line_q;
  logic [BEAT_W-1:0] last_beat_q;
  pos_t row_q;
  plane_t plane_q;
  flat_row_t flat_row_q;
  flat_row_t line_q;
  logic [BEAT_W-1:0] beat_q;
  logic first_q;

  // frame geometry
  // The last beat of a line is bits 7 to 4 of n_r' - 1. A 2D block is one
  // plane and takes its flat stride, first flat row and line count straight
  // from the descriptor. A 3D block spends a setup cycle after the start, in
  // which the pushed stride, the offset and n_d' n_c' are put back together
  // from the registered plane quotients by shifts and adds. The descriptor
  // arrives late in the start cycle and leaves no room for them there.
  logic [ROWS_W-1:0] start_rows;
  logic [PLANES_W-1:0] start_planes;
  logic [BEAT_W-1:0] start_last_beat;
  logic [PLANE_STEP_W-1:0] offset_planes_q;
  line_count_t setup_lines;
  logic setup;

  function automatic line_count_t scaled_rows(logic [ROWS_W-1:0] rows, logic [PLANES_W-1:0] factor);
    line_count_t sum;
    sum = '0;
    for (int b = 0; b < PLANES_W; b++) begin
      if (factor[b]) begin
        sum = sum + (LINE_COUNT_W'(rows) << b);
      end
    end
    return sum;
  endfunction

  assign start_rows = ROWS_W'(line_n(unload_desc.col_code, unload_desc.col_short));
  assign start_planes = unload_desc.depth_en ? PLANES_W'(line_n(
      unload_desc.depth_code, unload_desc.depth_short
  )) : PLANES_W'(1);
  assign setup = state_q == RETURN_SETUP;
  assign setup_lines = scaled_rows(rows_q, planes_q);
  assign start_last_beat = BEAT_W'((line_n(
      unload_desc.row_code, unload_desc.row_short
  ) - 1) >> (POS_W - BEAT_W));

  // credit
  // every read pushes one beat, so a read is issued only while the fifo has
  // room for it and for every read still in the pipeline
  logic [LEVEL_W-1:0] fifo_level;
  logic [INFLIGHT_W-1:0] inflight;
  logic credit_ok;
  logic issue;
  logic start;
  logic line_end;
  logic frame_end;
  logic sent_last;

  assign credit_ok = CREDIT_W'(fifo_level) + CREDIT_W'(inflight) < CREDIT_W'(DEPTH);
  assign start = state_q == RETURN_IDLE && return_ready;
  assign issue = credit_ok && state_q == RETURN_READ;
  assign line_end = beat_q == last_beat_q;
  assign frame_end = line_end && line_q == last_line_q;

  // next flat row in channel order
  // The row steps by the stride and carries into the plane, and the plane
  // steps by the plane quotient and wraps at n_d'. The flat row steps by the
  // pushed stride beside them and wraps at n_d' n_c' by its own compare, to
  // keep it off the carry chain. Each sum stays below twice its bound, so one
  // conditional subtract reduces it.
  logic [ROWS_W-1:0] row_sum;
  logic [ROWS_W:0] row_wrapped;
  logic row_carry;
  pos_t next_row;
  logic [PLANES_W-1:0] plane_sum;
  logic [PLANES_W:0] plane_wrapped;
  logic plane_wrap;
  plane_t next_plane;
  line_count_t flat_sum;
  logic [LINE_COUNT_W:0] flat_wrapped;
  logic flat_wrap;
  flat_row_t next_flat_row;

  assign row_sum = ROWS_W'(row_q) + ROWS_W'(stride_q);
  assign row_wrapped = {1'b0, row_sum} - {1'b0, rows_q};
  assign row_carry = !row_wrapped[ROWS_W];
  assign next_row = row_carry ? row_wrapped[POS_W-1:0] : row_sum[POS_W-1:0];

  assign plane_sum = PLANES_W'(plane_q) + PLANES_W'(stride_planes_q) + PLANES_W'(row_carry);
  assign plane_wrapped = {1'b0, plane_sum} - {1'b0, planes_q};
  assign plane_wrap = !plane_wrapped[PLANES_W];
  assign next_plane = plane_wrap ? plane_wrapped[PLANE_W-1:0] : plane_sum[PLANE_W-1:0];

  assign flat_sum = LINE_COUNT_W'(flat_row_q) + LINE_COUNT_W'(flat_stride_q);
  assign flat_wrapped = {1'b0, flat_sum} - {1'b0, lines_q};
  assign flat_wrap = !flat_wrapped[LINE_COUNT_W];
  assign next_flat_row = flat_wrap ? flat_wrapped[FLAT_ROW_W-1:0] : flat_sum[FLAT_ROW_W-1:0];

  // read issue
  token_t issue_token;

  assign issue_token = '{first: first_q, last: frame_end};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RETURN_IDLE;
      row_q <= '0;
      plane_q <= '0;
      flat_row_q <= '0;
      line_q <= '0;
      beat_q <= '0;
      first_q <= 1'b0;
    end else begin
      case (state_q)
        RETURN_IDLE: begin
          if (start) begin
            state_q <= unload_desc.depth_en ? RETURN_SETUP : RETURN_READ;
            row_q <= unload_desc.offset;
            plane_q <= plane_t'(unload_desc.offset_planes);
            flat_row_q <= FLAT_ROW_W'(unload_desc.offset);
            line_q <= '0;
            beat_q <= '0;
            first_q <= 1'b1;
          end
        end
        RETURN_SETUP: begin
          state_q <= RETURN_READ;
          flat_row_q <= FLAT_ROW_W'(scaled_rows(rows_q, PLANES_W'(offset_planes_q))) + flat_row_q;
        end
        RETURN_READ: begin
          if (issue) begin
            first_q <= 1'b0;
            if (!line_end) begin
              beat_q <= beat_q + 1'b1;
            end else begin
              beat_q <= '0;
              row_q <= next_row;
              plane_q <= next_plane;
              flat_row_q <= next_flat_row;
              line_q <= line_q + 1'b1;
              if (frame_end) begin
                state_q <= RETURN_DRAIN;
              end
            end
          end
        end
        RETURN_DRAIN: begin
          if (sent_last) begin
            state_q <= RETURN_RELEASE;
          end
        end
        default: state_q <= RETURN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      buffer_q <= unload_buffer;
      row_code_q <= unload_desc.row_code;
      row_short_q <= unload_desc.row_short;
      col_code_q <= unload_desc.col_code;
      col_short_q <= unload_desc.col_short;
      rows_q <= start_rows;
      planes_q <= start_planes;
      stride_q <= unload_desc.stride;
      stride_planes_q <= unload_desc.stride_planes;
      offset_planes_q <= unload_desc.offset_planes;
      last_beat_q <= start_last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      lines_q <= LINE_COUNT_W'(start_rows);
      flat_stride_q <= FLAT_ROW_W'(unload_desc.stride);
      last_line_q <= FLAT_ROW_W'(start_rows - 1'b1);
    end else if (setup) begin
      lines_q <= setup_lines;
      flat_stride_q <= FLAT_ROW_W'(scaled_rows(rows_q, PLANES_W'(stride_planes_q))) + flat_stride_q;
      last_line_q <= FLAT_ROW_W'(setup_lines - 1'b1);
    end
  end

  // read pipeline
  line_req_t issue_req;
  logic [PIPE_STAGES-1:0] pipe_valid_q;
  // the tokens are read from the capture register alone
  /* verilator lint_off UNUSEDSIGNAL */
  token_t [PIPE_STAGES-1:0] pipe_token_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic capture_valid_q;
  token_t capture_token;
  logic [NUM_BANKS-1:0][LLR_W-1:0] capture_llr;
  ret_beat_t capture_q;

  assign issue_req = '{
          valid: issue,
          buffer: buffer_q,
          row_code: row_code_q,
          row_short: row_short_q,
          col_code: col_code_q,
          col_short: col_short_q,
          plane: plane_q,
          row: flat_row_q,
          beat: beat_q
      };

  vx_read_pipeline #(
      .token_t(token_t),
      .data_t (logic [NUM_BANKS-1:0][LLR_W-1:0]),
      .LATENCY(ARRAY_RETURN_LATENCY)
  ) u_read_pipeline (
      .clk(clk),
      .rst_n(rst_n),
      .issue_req(issue_req),
      .issue_token(issue_token),
      .array_req(array_return_req),
      .array_data(array_return_data),
      .stage_valid(pipe_valid_q),
      .stage_token(pipe_token_q),
      .capture_valid(capture_valid_q),
      .capture_token(capture_token),
      .capture_data(capture_llr),
      .inflight(inflight)
  );

  assign capture_q = '{llr: capture_llr, first: capture_token.first, last: capture_token.last};

  // output fifo
  // The fifo keeps the 6-bit values and the lanes are widened on the way
  // out, which saves a quarter of its flops.
  logic fifo_in_ready;
  ret_beat_t fifo_out;

  vx_sync_fifo #(
      .T(ret_beat_t),
      .DEPTH(DEPTH)
  ) u_ret_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(capture_valid_q),
      .in_ready(fifo_in_ready),
      .in_data(capture_q),
      .out_valid(m_ret_tvalid),
      .out_ready(m_ret_tready),
      .out_data(fifo_out),
      .level(fifo_level)
  );

  // lane k: the value sign-extended to 7 bits, and a zero erasure bit
  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      m_ret_tdata[IN_LANE_W*k+:IN_LANE_W] = {1'b0, fifo_out.llr[k][LLR_W-1], fifo_out.llr[k]};
    end
  end

  // The fifo storage has no reset, so the flags are held low without a beat
  // to keep them known from the first cycle of reset.
  assign m_ret_tuser = m_ret_tvalid && fifo_out.first;
  assign m_ret_tlast = m_ret_tvalid && fifo_out.last;

  // frame release
  assign sent_last   = m_ret_tvalid && m_ret_tready && m_ret_tlast;
  assign return_done = sent_last;

`ifndef SYNTHESIS
  logic busy;
  int unsigned expected_beats;
  int unsigned pushed_beats_q;
  int unsigned row_words;
  int unsigned first_flat_row_q;
  int unsigned pushed_stride_q;
  int unsigned request_line_q;
  int unsigned expected_flat_row;
  logic [MAX_FLAT_ROWS-1:0] rows_seen_q;

  assign busy = state_q != RETURN_IDLE && state_q != RETURN_RELEASE;
  assign row_words = line_words(row_code_q, row_short_q);
  assign expected_beats = 32'(lines_q) * ((row_words + 1) / 2);

  // line i of the frame is flat row (offset + stride i) mod n_d' n_c'
  assign expected_flat_row = (first_flat_row_q + pushed_stride_q * request_line_q) % 32'(lines_q);

  always_ff @(posedge clk) begin
    if (start) begin
      first_flat_row_q <= 32'(unload_desc.offset_planes) * 32'(start_rows) + 32'(unload_desc.offset);
      pushed_stride_q <= 32'(unload_desc.stride_planes) * 32'(start_rows) + 32'(unload_desc.stride);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_beats_q <= 0;
      request_line_q <= 0;
      rows_seen_q <= '0;
    end else begin
      if (start) begin
        pushed_beats_q <= 0;
        request_line_q <= 0;
        rows_seen_q <= '0;
      end else begin
        if (capture_valid_q) begin
          pushed_beats_q <= pushed_beats_q + 1;
        end
        if (array_return_req.valid && array_return_req.beat == '0) begin
          rows_seen_q[array_return_req.row] <= 1'b1;
        end
        if (array_return_req.valid && array_return_req.beat == last_beat_q) begin
          request_line_q <= request_line_q + 1;
        end
      end
    end
  end

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_ret_tvalid)
  else $error("vx_return_unit: m_ret_tvalid in reset");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_ret_tvalid, m_ret_tuser, m_ret_tlast, return_done, array_return_req.valid}
  ));

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ret_tvalid && !m_ret_tready |=> m_ret_tvalid && $stable(
      m_ret_tdata
  ) && $stable(
      m_ret_tuser
  ) && $stable(
      m_ret_tlast
  ))
  else $error("vx_return_unit: return beat withdrawn or changed while stalled");

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid_q |-> fifo_in_ready)
  else $error("vx_return_unit: beat pushed without credit");

  a_credit_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_level) + 32'(inflight) <= DEPTH)
  else
    $error("vx_return_unit: fifo level %0d and %0d reads in flight, depth %0d",
           $sampled(fifo_level), $sampled(inflight), DEPTH);

  a_start_with_empty_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> pipe_valid_q == '0 && !capture_valid_q && !m_ret_tvalid)
  else $error("vx_return_unit: frame started with beats of the last frame in flight");

  a_done_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) return_done |-> return_ready)
  else $error("vx_return_unit: return_done without return_ready");

  a_done_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) return_done |-> state_q == RETURN_DRAIN)
  else $error("vx_return_unit: return_done outside a frame");

  // one frame for each rise of return_ready
  a_ready_falls_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) return_done |=> !return_ready)
  else $error("vx_return_unit: return_ready still high after the frame was sent");

  a_ready_held_while_returning :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy |-> return_ready && unload_buffer == buffer_q)
  else $error("vx_return_unit: return_ready or unload_buffer changed during a frame");

  a_interleave_reduced :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ROWS_W'(unload_desc.stride) < start_rows && ROWS_W'(unload_desc.offset) < start_rows
      && (unload_desc.depth_en ? PLANES_W'(unload_desc.offset_planes) < start_planes
      : unload_desc.stride_planes == '0 && unload_desc.offset_planes == '0))
  else $error("vx_return_unit: stride or offset not reduced by n_c'");

  a_shortening_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> 32'(unload_desc.row_short) <= short_max(
      unload_desc.row_code
  ) && 32'(unload_desc.col_short) <= short_max(
      unload_desc.col_code
  ) && (!unload_desc.depth_en || 32'(unload_desc.depth_short) <= short_max(
      unload_desc.depth_code
  )))
  else $error("vx_return_unit: shortening past n/16 of its code");

  a_block_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> 32'(start_rows) * 32'(start_planes) <= MAX_FLAT_ROWS)
  else $error("vx_return_unit: %0d flat rows", 32'(start_rows) * 32'(start_planes));

  a_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_return_req.valid |-> LINE_COUNT_W'(array_return_req.row) < lines_q &&
      PLANES_W'(array_return_req.plane) < planes_q &&
      32'(array_return_req.row) >= 32'(array_return_req.plane) * 32'(rows_q) &&
      32'(array_return_req.row) < (32'(array_return_req.plane) + 1) * 32'(rows_q) &&
      array_return_req.beat <= last_beat_q && 2 * 32'(array_return_req.beat) < row_words)
  else
    $error(
        "vx_return_unit: read of flat row %0d in plane %0d beat %0d outside the block",
        array_return_req.row,
        array_return_req.plane,
        array_return_req.beat
    );

  a_channel_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_return_req.valid |-> 32'(array_return_req.row) == expected_flat_row)
  else
    $error(
        "vx_return_unit: line %0d reads flat row %0d, %0d expected",
        request_line_q,
        array_return_req.row,
        expected_flat_row
    );

  // the plane wraps exactly when the flat row passes n_d' n_c'
  a_wraps_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RETURN_READ |-> plane_wrap == flat_wrap)
  else $error("vx_return_unit: plane and flat row wrap apart from flat row %0d", flat_row_q);

  a_row_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_return_req.valid && array_return_req.beat == '0 |-> !rows_seen_q[array_return_req.row])
  else $error("vx_return_unit: flat row %0d read twice in one frame", array_return_req.row);

  a_every_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) return_done |-> $countones(
      rows_seen_q
  ) == 32'(lines_q))
  else $error("vx_return_unit: frame ended with %0d of %0d rows", $countones(rows_seen_q), lines_q);

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid_q && capture_q.last |-> pushed_beats_q + 1 == expected_beats)
  else
    $error(
        "vx_return_unit: %0d beats in the frame, %0d expected", pushed_beats_q + 1, expected_beats
    );

  a_first_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid_q |-> capture_q.first == (pushed_beats_q == 0));

  // the second word of a single-word beat is not read, and the array returns zero
  a_half_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_valid_q[PIPE_STAGES-1] && row_words % 2 == 1 && $past(
      array_return_req.beat, ARRAY_RETURN_LATENCY
  ) == last_beat_q |-> array_return_data[NUM_BANKS-1:NUM_BANKS/2] == '0)
  else $error("vx_return_unit: lanes past the line are not zero");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid_q[PIPE_STAGES-1] |-> !$isunknown(
      array_return_data
  ))
  else $error("vx_return_unit: unknown return data");

  // the return pass saturates every value to -31..31
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_lane_check
    a_value_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        pipe_valid_q[PIPE_STAGES-1] |-> array_return_data[k] != LLR_W'(1 << (LLR_W - 1)))
    else $error("vx_return_unit: lane %0d holds -32", k);
  end
`endif

endmodule
