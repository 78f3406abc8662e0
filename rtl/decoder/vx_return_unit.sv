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

  typedef enum logic [1:0] {
    RETURN_IDLE,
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
  logic [ROWS_W-1:0] rows_q;
  pos_t stride_q;
  pos_t last_line_q;
  logic [BEAT_W-1:0] last_beat_q;
  pos_t row_q;
  pos_t line_q;
  logic [BEAT_W-1:0] beat_q;
  logic first_q;

  // frame geometry
  // the last beat of a line is bits 7 to 4 of n_r' - 1
  logic [ROWS_W-1:0] start_rows;
  logic [BEAT_W-1:0] start_last_beat;

  assign start_rows = ROWS_W'(line_n(unload_desc.col_code, unload_desc.col_short));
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

  // next row in channel order
  // row + stride stays below 2 n_c', so one conditional subtract reduces it
  logic [ROWS_W-1:0] row_sum;
  logic [ROWS_W:0] row_wrapped;
  pos_t next_row;

  assign row_sum = ROWS_W'(row_q) + ROWS_W'(stride_q);
  assign row_wrapped = {1'b0, row_sum} - {1'b0, rows_q};
  assign next_row = row_wrapped[ROWS_W] ? row_sum[POS_W-1:0] : row_wrapped[POS_W-1:0];

  // read issue
  token_t issue_token;

  assign issue_token = '{first: first_q, last: frame_end};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RETURN_IDLE;
      row_q   <= '0;
      line_q  <= '0;
      beat_q  <= '0;
      first_q <= 1'b0;
    end else begin
      case (state_q)
        RETURN_IDLE: begin
          if (start) begin
            state_q <= RETURN_READ;
            row_q   <= unload_desc.offset;
            line_q  <= '0;
            beat_q  <= '0;
            first_q <= 1'b1;
          end
        end
        RETURN_READ: begin
          if (issue) begin
            first_q <= 1'b0;
            if (!line_end) begin
              beat_q <= beat_q + 1'b1;
            end else begin
              beat_q <= '0;
              row_q  <= next_row;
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
      rows_q <= start_rows;
      stride_q <= unload_desc.stride;
      last_line_q <= pos_t'(start_rows - 1'b1);
      last_beat_q <= start_last_beat;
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
          col_code: CODE_N64,
          col_short: '0,
          plane: '0,
          row: FLAT_ROW_W'(row_q),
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
  logic [MAX_N-1:0] rows_seen_q;

  assign busy = state_q != RETURN_IDLE && state_q != RETURN_RELEASE;
  assign row_words = line_words(row_code_q, row_short_q);
  assign expected_beats = 32'(rows_q) * ((row_words + 1) / 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_beats_q <= 0;
      rows_seen_q <= '0;
    end else begin
      if (start) begin
        pushed_beats_q <= 0;
        rows_seen_q <= '0;
      end else begin
        if (capture_valid_q) begin
          pushed_beats_q <= pushed_beats_q + 1;
        end
        if (array_return_req.valid && array_return_req.beat == '0) begin
          rows_seen_q[array_return_req.row[POS_W-1:0]] <= 1'b1;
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
      start |-> ROWS_W'(unload_desc.stride) < start_rows && ROWS_W'(unload_desc.offset) < start_rows)
  else $error("vx_return_unit: stride or offset not below n_c'");

  a_shortening_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> 32'(unload_desc.row_short) <= short_max(
      unload_desc.row_code
  ) && 32'(unload_desc.col_short) <= short_max(
      unload_desc.col_code
  ))
  else $error("vx_return_unit: shortening past n/16 of its code");

  a_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_return_req.valid |-> ROWS_W'(array_return_req.row) < rows_q &&
      array_return_req.beat <= last_beat_q && 2 * 32'(array_return_req.beat) < row_words)
  else
    $error(
        "vx_return_unit: read of row %0d beat %0d outside the block",
        array_return_req.row,
        array_return_req.beat
    );

  a_row_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_return_req.valid && array_return_req.beat == '0 |-> !rows_seen_q[array_return_req.row[POS_W-1:0]])
  else $error("vx_return_unit: row %0d read twice in one frame", array_return_req.row);

  a_every_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) return_done |-> $countones(
      rows_seen_q
  ) == 32'(rows_q))
  else $error("vx_return_unit: frame ended with %0d of %0d rows", $countones(rows_seen_q), rows_q);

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
