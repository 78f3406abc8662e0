module vx_output_unit #(
    parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      unload_ready,
    input  logic              [                  1:0] unload_buffer,
    // the codes, shortenings and row map of the descriptor shape the unload
    /* verilator lint_off UNUSEDSIGNAL */
    input  vx_pkg::dec_desc_t                         unload_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  vx_pkg::status_t                           unload_status,
    output logic                                      unload_done,
    output vx_pkg::line_req_t                         array_unload_req,
    input  logic              [vx_pkg::NUM_BANKS-1:0] array_unload_data,
    output logic                                      m_dec_tvalid,
    input  logic                                      m_dec_tready,
    output logic              [                 63:0] m_dec_tdata,
    output logic              [                  1:0] m_dec_tuser,
    output logic                                      m_dec_tlast,
    output logic                                      status_sent,
    output vx_pkg::status_t                           sent_status
);

  import vx_pkg::*;

  localparam int unsigned DEPTH = CFG.out_fifo_depth;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned READ_W = 16;
  localparam int unsigned BITS_W = 5;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned STATUS_INDEX_W = 4;
  localparam int unsigned PIPE_STAGES = ARRAY_UNLOAD_LATENCY + 1;
  localparam int unsigned INFLIGHT_W = $clog2(PIPE_STAGES + 2);
  localparam int unsigned CREDIT_W = LEVEL_W + 1;

  if (CFG.max_n != MAX_N) begin : g_size_check
    $error("vx_output_unit: configured line length %0d differs from MAX_N", CFG.max_n);
  end

  if (DEPTH < PIPE_STAGES + 2) begin : g_depth_check
    $error("vx_output_unit: output fifo of %0d beats cannot keep the read pipeline busy", DEPTH);
  end

  if ((1 << STATUS_INDEX_W) < STATUS_BEATS) begin : g_status_check
    $error(
        "vx_output_unit: status index of %0d bits cannot count the status beats", STATUS_INDEX_W
    );
  end

  typedef enum logic [2:0] {
    UNLOAD_IDLE,
    UNLOAD_SEEK,
    UNLOAD_READ,
    UNLOAD_FLUSH,
    UNLOAD_STATUS,
    UNLOAD_DRAIN,
    UNLOAD_RELEASE
  } unload_state_e;

  // a token that is neither a read nor a status beat flushes the packer
  typedef struct packed {
    logic read;
    logic status;
    logic last;
    logic [BITS_W-1:0] bits;
    logic [STATUS_INDEX_W-1:0] status_index;
  } token_t;

  typedef struct packed {
    logic [AXIS_OUT_W-1:0] data;
    logic [OUT_USER_W-1:0] user;
    logic last;
  } out_beat_t;

  unload_state_e state_q;
  logic row_only_q;
  logic [1:0] buffer_q;
  code_e row_code_q;
  short_t row_short_q;
  code_e col_code_q;
  short_t col_short_q;
  status_t status_q;
  pos_t row_q;
  plane_t plane_q;
  flat_row_t flat_row_q;
  logic [BEAT_W-1:0] beat_q;
  logic [STATUS_INDEX_W-1:0] status_index_q;
  pos_t next_row;
  logic more_rows;
  logic take_row;

  // block geometry
  // The last data bit of a row is k_r'-1, so the last read beat and its bit
  // count come from the bits of k_r'-1 without a divider.
  pos_t last_data_bit;
  logic [BEAT_W-1:0] last_beat;
  logic [BITS_W-1:0] last_beat_bits;
  pos_t last_row;
  plane_t last_plane;
  flat_row_t plane_skip;
  logic [STATUS_INDEX_W-1:0] last_status_index;

  assign last_data_bit = pos_t'(code_k(
      unload_desc.row_code
  ) - 1) - pos_t'(SHORT_UNIT * unload_desc.row_short);

  // credit
  // every token pushes at most one beat, so a token is issued only while the
  // fifo has room for it and for every token still in the read pipeline
  logic [LEVEL_W-1:0] fifo_level;
  logic [INFLIGHT_W-1:0] inflight;
  logic credit_ok;
  logic issue;
  logic start;
  logic idle;
  logic row_end;
  logic plane_end;

  assign credit_ok = CREDIT_W'(fifo_level) + CREDIT_W'(inflight) < CREDIT_W'(DEPTH);
  assign idle = state_q == UNLOAD_IDLE;
  assign start = idle && unload_ready;
  assign issue = credit_ok
      && (state_q == UNLOAD_READ || state_q == UNLOAD_FLUSH || state_q == UNLOAD_STATUS);
  assign row_end = beat_q == last_beat;
  assign plane_end = row_q == last_row;

  // token issue
  token_t issue_token;
  logic   sent_last;

  assign issue_token = '{
          read: state_q == UNLOAD_READ,
          status: state_q == UNLOAD_STATUS,
          last: status_index_q == last_status_index,
          bits: row_end ? last_beat_bits : BITS_W'(READ_W),
          status_index: status_index_q
      };

  // read order
  // The data rows of a 3D block are read plane by plane. The flat row steps
  // by one inside a plane and past the n_c' - k_c' parity rows to the next
  // plane, so no product is formed on the request path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= UNLOAD_IDLE;
      row_only_q <= 1'b0;
      row_q <= '0;
      plane_q <= '0;
      flat_row_q <= '0;
      beat_q <= '0;
      status_index_q <= '0;
    end else begin
      case (state_q)
        UNLOAD_IDLE: begin
          if (start) begin
            state_q <= unload_desc.row_only ? UNLOAD_SEEK : UNLOAD_READ;
            row_only_q <= unload_desc.row_only;
            row_q <= '0;
            plane_q <= '0;
            flat_row_q <= '0;
            beat_q <= '0;
            status_index_q <= '0;
          end
        end
        UNLOAD_SEEK: begin
          row_q <= next_row;
          flat_row_q <= FLAT_ROW_W'(next_row);
          state_q <= more_rows ? UNLOAD_READ : UNLOAD_FLUSH;
        end
        UNLOAD_READ: begin
          if (issue) begin
            if (!row_end) begin
              beat_q <= beat_q + 1'b1;
            end else if (row_only_q) begin
              beat_q <= '0;
              row_q <= next_row;
              flat_row_q <= FLAT_ROW_W'(next_row);
              if (!more_rows) begin
                state_q <= UNLOAD_FLUSH;
              end
            end else if (plane_end) begin
              beat_q <= '0;
              row_q <= '0;
              plane_q <= plane_q + 1'b1;
              flat_row_q <= flat_row_q + plane_skip;
              if (plane_q == last_plane) begin
                state_q <= UNLOAD_FLUSH;
              end
            end else begin
              beat_q <= '0;
              row_q <= row_q + 1'b1;
              flat_row_q <= flat_row_q + 1'b1;
            end
          end
        end
        UNLOAD_FLUSH: begin
          if (issue) begin
            state_q <= UNLOAD_STATUS;
          end
        end
        UNLOAD_STATUS: begin
          if (issue) begin
            status_index_q <= status_index_q + 1'b1;
            if (status_index_q == last_status_index) begin
              state_q <= UNLOAD_DRAIN;
            end
          end
        end
        UNLOAD_DRAIN: begin
          if (sent_last) begin
            state_q <= UNLOAD_RELEASE;
          end
        end
        default: state_q <= UNLOAD_IDLE;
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
      status_q <= unload_status;
      last_beat <= last_data_bit[POS_W-1-:BEAT_W];
      last_beat_bits <= BITS_W'(last_data_bit[BITS_W-2:0]) + 1'b1;
      last_row <= pos_t'(code_k(
          unload_desc.col_code
      ) - 1) - pos_t'(SHORT_UNIT * unload_desc.col_short);
      last_plane <= unload_desc.depth_en ? plane_t'(code_k(
          unload_desc.depth_code
      ) - 1) - plane_t'(SHORT_UNIT * unload_desc.depth_short) : '0;
      plane_skip <= FLAT_ROW_W'(code_n(unload_desc.col_code) - code_k(unload_desc.col_code) + 1);
      last_status_index <= STATUS_INDEX_W'(status_beat_count(unload_desc.depth_en) - 1);
    end
  end

  // read pipeline
  line_req_t issue_req;
  line_req_t pipe_req;
  logic [PIPE_STAGES-1:0] pipe_valid_q;
  token_t [PIPE_STAGES-1:0] pipe_token_q;
  logic pack_valid_q;
  token_t pack_token_q;
  logic [READ_W-1:0] pack_data_q;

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
      .data_t (logic [READ_W-1:0]),
      .LATENCY(ARRAY_UNLOAD_LATENCY)
  ) u_read_pipeline (
      .clk(clk),
      .rst_n(rst_n),
      .issue_req(issue_req),
      .issue_token(issue_token),
      .array_req(pipe_req),
      .array_data(array_unload_data),
      .stage_valid(pipe_valid_q),
      .stage_token(pipe_token_q),
      .capture_valid(pack_valid_q),
      .capture_token(pack_token_q),
      .capture_data(pack_data_q),
      .inflight(inflight)
  );

  // flush and status tokens pass the pipeline without a read
  always_comb begin
    array_unload_req = pipe_req;
    array_unload_req.valid = pipe_valid_q[0] && pipe_token_q[0].read;
  end

  // bit packing
  logic push;
  logic push_q;
  out_beat_t push_beat;

  vx_output_packer #(
      .token_t(token_t),
      .beat_t(out_beat_t),
      .READ_W(READ_W),
      .STATUS_INDEX_W(STATUS_INDEX_W)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .idle(idle),
      .status(status_q),
      .pack_valid(pack_valid_q),
      .pack_token(pack_token_q),
      .pack_data(pack_data_q),
      .next_valid(pipe_valid_q[PIPE_STAGES-1]),
      .next_token(pipe_token_q[PIPE_STAGES-1]),
      .push(push),
      .push_beat(push_beat),
      .fifo_write(push_q)
  );

  // output fifo
  logic fifo_in_ready;
  out_beat_t fifo_out;

  vx_sync_fifo #(
      .T(out_beat_t),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_q),
      .in_ready(fifo_in_ready),
      .in_data(push_beat),
      .out_valid(m_dec_tvalid),
      .out_ready(m_dec_tready),
      .out_data(fifo_out),
      .level(fifo_level)
  );

  // The fifo storage has no reset, so the flags are held low without a beat
  // to keep them known from the first cycle of reset.
  assign m_dec_tdata = fifo_out.data;
  assign m_dec_tuser = m_dec_tvalid ? fifo_out.user : '0;
  assign m_dec_tlast = m_dec_tvalid && fifo_out.last;

  // block release
  logic done_q;

  assign sent_last = m_dec_tvalid && m_dec_tready && m_dec_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= sent_last;
    end
  end

  assign unload_done = done_q;
  assign status_sent = done_q;
  assign sent_status = status_q;

  // listed rows of a row-only block
  assign take_row = row_only_q
      && (state_q == UNLOAD_SEEK || (state_q == UNLOAD_READ && issue && row_end));

  vx_output_row_seek u_row_seek (
      .clk(clk),
      .rst_n(rst_n),
      .load(idle),
      .row_map(unload_desc.row_map),
      .take(take_row),
      .last_row(last_row),
      .next_row(next_row),
      .more_rows(more_rows)
  );

`ifndef SYNTHESIS
  logic busy;
  code_e row_code_seen;
  code_e col_code_seen;
  short_t row_short_seen;
  short_t col_short_seen;
  logic row_only_seen;
  logic depth_seen;
  logic [MAX_N-1:0] row_map_seen;
  int unsigned row_words;
  int unsigned block_rows;
  int unsigned data_rows;
  int unsigned data_planes;
  int unsigned read_plane_row;
  logic [BLOCK_COUNT_W-1:0] data_beats_q;
  logic [BLOCK_COUNT_W-1:0] expected_data_beats;
  logic [BLOCK_COUNT_W-1:0] beats_q;
  logic [STATUS_INDEX_W:0] status_pushed_q;
  line_count_t rows_read_q;
  logic read_seen_q;
  flat_row_t read_row_q;
  logic [BEAT_W-1:0] read_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_code_seen <= CODE_N64;
      col_code_seen <= CODE_N64;
      row_short_seen <= '0;
      col_short_seen <= '0;
      row_only_seen <= 1'b0;
      depth_seen <= 1'b0;
      row_map_seen <= '0;
      data_planes <= 0;
    end else if (start) begin
      row_code_seen <= unload_desc.row_code;
      col_code_seen <= unload_desc.col_code;
      row_short_seen <= unload_desc.row_short;
      col_short_seen <= unload_desc.col_short;
      row_only_seen <= unload_desc.row_only;
      depth_seen <= unload_desc.depth_en;
      row_map_seen <= unload_desc.row_map;
      data_planes <= unload_desc.depth_en ? line_k(
          unload_desc.depth_code, unload_desc.depth_short
      ) : 1;
    end
  end

  // a row-only block sends the listed rows below k_c', any other block rows 0 to k_c'-1
  always_comb begin
    data_rows = 0;
    for (int unsigned r = 0; r < MAX_N; r++) begin
      if (r < line_k(col_code_seen, col_short_seen) && (!row_only_seen || row_map_seen[r])) begin
        data_rows++;
      end
    end
  end

  assign busy = state_q != UNLOAD_IDLE && state_q != UNLOAD_RELEASE;
  assign row_words = line_words(row_code_seen, row_short_seen);
  assign block_rows = line_n(col_code_seen, col_short_seen);
  assign expected_data_beats = BLOCK_COUNT_W'((line_k(
      row_code_seen, row_short_seen
  ) * data_rows * data_planes + 63) / 64);
  assign read_plane_row = 32'(array_unload_req.row) - 32'(array_unload_req.plane) * block_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_beats_q <= '0;
      beats_q <= '0;
      status_pushed_q <= '0;
    end else if (start) begin
      data_beats_q <= '0;
      beats_q <= '0;
      status_pushed_q <= '0;
    end else if (push) begin
      beats_q <= beats_q + 1'b1;
      if (!push_beat.user[1]) begin
        data_beats_q <= data_beats_q + 1'b1;
      end else begin
        status_pushed_q <= status_pushed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_read_q <= '0;
      read_seen_q <= 1'b0;
    end else if (start) begin
      rows_read_q <= '0;
      read_seen_q <= 1'b0;
    end else if (array_unload_req.valid) begin
      rows_read_q <= rows_read_q + LINE_COUNT_W'(array_unload_req.beat == '0);
      read_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q  <= '0;
      read_beat_q <= '0;
    end else if (array_unload_req.valid) begin
      read_row_q  <= array_unload_req.row;
      read_beat_q <= array_unload_req.beat;
    end
  end

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_dec_tvalid);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_tvalid && !m_dec_tready |=> m_dec_tvalid && $stable(
      m_dec_tdata
  ) && $stable(
      m_dec_tuser
  ) && $stable(
      m_dec_tlast
  ))
  else $error("vx_output_unit: output beat withdrawn or changed while stalled");

  a_start_with_empty_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> pipe_valid_q == '0 && !pack_valid_q)
  else $error("vx_output_unit: block started with tokens in the read pipeline");

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_in_ready)
  else $error("vx_output_unit: beat pushed without credit");

  a_credit_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_level) + 32'(inflight) <= DEPTH)
  else
    $error("vx_output_unit: fifo level %0d and %0d tokens in flight, depth %0d",
           $sampled(fifo_level), $sampled(inflight), DEPTH);

  a_ready_held_while_unloading :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy |-> unload_ready && unload_buffer == buffer_q);

  a_status_maps_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (unload_status.fail_row_map >> line_n(
      unload_desc.col_code, unload_desc.col_short
  )) == '0 && (unload_status.fail_col_map >> line_n(
      unload_desc.row_code, unload_desc.row_short
  )) == '0);

  // a 2D block has no plane map and no depth-line count
  a_status_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> unload_status.depth == unload_desc.depth_en && (unload_desc.depth_en
      ? (unload_status.fail_plane_map >> line_n(
      unload_desc.depth_code, unload_desc.depth_short
  )) == '0 : unload_status.fail_plane_map == '0 && unload_status.fail_depth_count == '0))
  else $error("vx_output_unit: third-dimension fields of the status disagree with the descriptor");

  a_row_only_2d :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> !(unload_desc.row_only && unload_desc.depth_en))
  else $error("vx_output_unit: row-only block with a depth code");

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_unload_req.valid |-> 32'(array_unload_req.row) >= 32'(array_unload_req.plane) * block_rows
      && read_plane_row <= 32'(last_row) && array_unload_req.plane <= last_plane &&
      array_unload_req.beat <= last_beat)
  else
    $error(
        "vx_output_unit: read of flat row %0d in plane %0d outside the data",
        array_unload_req.row,
        array_unload_req.plane
    );

  a_read_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_unload_req.valid |-> read_plane_row < line_k(
      col_code_seen, col_short_seen
  ) && 32'(array_unload_req.plane) < data_planes && 2 * 32'(array_unload_req.beat) < row_words &&
      array_unload_req.row_code == row_code_seen && array_unload_req.row_short == row_short_seen &&
      array_unload_req.col_code == col_code_seen && array_unload_req.col_short == col_short_seen)
  else
    $error(
        "vx_output_unit: read of flat row %0d beat %0d outside the block",
        array_unload_req.row,
        array_unload_req.beat
    );

  // the second word of a beat past the line is not read, and its lanes must stay out of the data
  a_read_within_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_unload_req.valid && 2 * 32'(array_unload_req.beat) + 1 == row_words
      |-> 32'(pipe_token_q[0].bits) <= LANES)
  else $error("vx_output_unit: bits taken past the line in beat %0d", array_unload_req.beat);

  a_shortening_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> 32'(unload_desc.row_short) <= short_max(
      unload_desc.row_code
  ) && 32'(unload_desc.col_short) <= short_max(
      unload_desc.col_code
  ) && (!unload_desc.depth_en || 32'(unload_desc.depth_short) <= short_max(
      unload_desc.depth_code
  )))
  else $error("vx_output_unit: shortening past n/16 of its code");

  a_data_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && push_beat.user[1] && pack_token_q.status_index == '0
      |-> data_beats_q == expected_data_beats)
  else $error("vx_output_unit: %0d data beats, %0d expected", data_beats_q, expected_data_beats);

  a_first_beat_marked :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_beat.user[0] == (beats_q == '0))
  else $error("vx_output_unit: first-beat marker on beat %0d of a block", $sampled(beats_q));

  a_status_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && push_beat.user[1] |-> pack_token_q.status_index == STATUS_INDEX_W'(status_pushed_q))
  else $error("vx_output_unit: status beat %0d out of order", pack_token_q.status_index);

  // tlast on beat 10 of a 2D block and on beat 11 of a 3D block
  a_status_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && push_beat.user[1]
      |-> push_beat.last == (32'(status_pushed_q) + 1 == status_beat_count(
      depth_seen
  )))
  else $error("vx_output_unit: tlast on status beat %0d", $sampled(status_pushed_q));

  a_rows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && push_beat.user[1] && pack_token_q.status_index == '0
      |-> 32'(rows_read_q) == data_rows * data_planes)
  else
    $error(
        "vx_output_unit: %0d rows read, %0d expected",
        $sampled(
            rows_read_q
        ),
        data_rows * data_planes
    );

  a_read_listed_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_unload_req.valid && row_only_seen |-> row_map_seen[array_unload_req.row[POS_W-1:0]])
  else $error("vx_output_unit: read of unlisted row %0d", $sampled(array_unload_req.row));

  // flat rows in increasing order, and the beats of a row one after another
  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_unload_req.valid |-> ((array_unload_req.beat == '0)
      ? !read_seen_q || array_unload_req.row > read_row_q
      : read_seen_q && array_unload_req.row == read_row_q && array_unload_req.beat == read_beat_q + 1'b1))
  else $error("vx_output_unit: flat row %0d read out of order", $sampled(array_unload_req.row));

  // flat row z n_c' + r as stepped, checked against the product
  a_flat_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == UNLOAD_READ && !row_only_q |-> 32'(flat_row_q) == 32'(plane_q) * block_rows + 32'(
      row_q
  ))
  else
    $error("vx_output_unit: flat row %0d is not row %0d of plane %0d", flat_row_q, row_q, plane_q);

  a_seek_only_row_only :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == UNLOAD_SEEK |-> row_only_q);

  a_row_only_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> unload_status.row_only == unload_desc.row_only &&
      !(unload_desc.row_only && unload_status.success) &&
      (unload_desc.row_only || !unload_status.rows_valid))
  else $error("vx_output_unit: row-only flags of the status disagree with the descriptor");

  a_last_on_status :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_tvalid && m_dec_tlast |-> m_dec_tuser == 2'b10);

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) unload_done |-> state_q == UNLOAD_RELEASE);

  // the register block adds up a copy of sent_status taken a cycle before status_sent
  a_status_held_before_sent :
  assert property (@(posedge clk) disable iff (!rst_n) status_sent |-> $stable(sent_status))
  else $error("vx_output_unit: sent_status changed in the cycle before status_sent");
`endif

endmodule
