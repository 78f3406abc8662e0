module vx_input_formatter #(
    parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          s_llr_tvalid,
    output logic                                                          s_llr_tready,
    input  logic               [                127:0]                    s_llr_tdata,
    input  logic                                                          s_llr_tuser,
    input  logic                                                          s_llr_tlast,
    input  logic                                                          s_hint_tvalid,
    output logic                                                          s_hint_tready,
    input  logic               [                 63:0]                    s_hint_tdata,
    input  logic                                                          s_hint_tuser,
    input  logic                                                          s_hint_tlast,
    input  logic                                                          desc_valid,
    input  vx_pkg::dec_desc_t                                             desc,
    output logic                                                          desc_pop,
    input  logic                                                          load_ready,
    input  logic               [                  1:0]                    load_buffer,
    output logic                                                          load_start,
    output logic                                                          load_done,
    output vx_pkg::load_info_t                                            load_info,
    output vx_pkg::line_req_t                                             array_load_req,
    output logic               [vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] array_load_llr,
    output logic               [vx_pkg::NUM_BANKS-1:0]                    array_load_hard
);

  import vx_pkg::*;

  localparam int unsigned LANES_IN = 16;
  localparam int unsigned BEAT_W = 4;
  localparam logic signed [IN_SOFT_W-1:0] SoftLimit = IN_SOFT_W'(LLR_MAX);

  if (CFG.max_n != MAX_N) begin : g_size_check
    $error("vx_input_formatter: configured line length %0d differs from MAX_N", CFG.max_n);
  end

  typedef enum logic [2:0] {
    INTAKE_RESET,
    INTAKE_WAIT_START,
    INTAKE_BLOCK,
    INTAKE_FILL,
    INTAKE_FINISH
  } intake_state_e;

  function automatic llr_t lane_llr(logic erased, logic signed [IN_SOFT_W-1:0] value);
    if (erased) begin
      return '0;
    end
    if (value > SoftLimit) begin
      return llr_t'(SoftLimit);
    end
    if (value < -SoftLimit) begin
      return llr_t'(-SoftLimit);
    end
    return llr_t'(value);
  endfunction

  intake_state_e state_q;
  intake_state_e state_next;
  dec_desc_t block_desc_q;
  logic [1:0] buffer_q;
  logic framing_error_q;
  logic checks_done;

  // marked beat that cut a block, kept until the fill ends
  logic held_valid_q;
  logic [AXIS_IN_W-1:0] held_data_q;
  logic held_last_q;

  // intake decisions
  logic port_start_q;
  logic held_start_q;
  logic can_start_next;
  logic held_valid_next;
  logic [AXIS_IN_W-1:0] beat_data;
  logic beat_last;
  // The intake reads the stream through these two gates alone, so that
  // s_llr_tvalid and s_llr_tuser drive little beside the desc_pop gate.
  logic ready_q;
  (* keep *) logic beat_taken;
  (* keep *) logic marker_taken;
  logic start_beat;
  logic block_beat;
  logic marker_cut;
  logic fill_beat;
  logic advance;

  assign beat_data = held_valid_q ? held_data_q : s_llr_tdata;
  assign beat_last = held_valid_q ? held_last_q : s_llr_tlast;
  assign beat_taken = s_llr_tvalid && ready_q;
  assign marker_taken = beat_taken && s_llr_tuser;
  assign start_beat = held_start_q || (port_start_q && marker_taken);
  assign block_beat = state_q == INTAKE_BLOCK && beat_taken && !marker_taken;
  assign marker_cut = state_q == INTAKE_BLOCK && marker_taken;
  assign fill_beat = state_q == INTAKE_FILL;
  assign advance = start_beat || block_beat || fill_beat;
  assign held_valid_next = marker_cut || (held_valid_q && !start_beat);

  // The start is armed a cycle ahead from desc_valid and load_ready, so that
  // no path runs from the queue or the scheduler to desc_pop. Both update at
  // the start edge, so nothing is armed in the cycle after a start. The hint
  // list joins them away from the stream inputs.
  logic hint_resolved;
  logic start_allowed;

  assign start_allowed = desc_valid && load_ready && (!desc.hint_en || hint_resolved);
  assign can_start_next = state_next == INTAKE_WAIT_START && start_allowed && !start_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_start_q <= 1'b0;
      held_start_q <= 1'b0;
      held_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      port_start_q <= can_start_next && !held_valid_next;
      held_start_q <= can_start_next && held_valid_next;
      held_valid_q <= held_valid_next;
      ready_q <= (can_start_next && !held_valid_next) || state_next == INTAKE_BLOCK;
    end
  end

  assign s_llr_tready = ready_q;

  always_ff @(posedge clk) begin
    if (state_q == INTAKE_BLOCK) begin
      held_data_q <= s_llr_tdata;
      held_last_q <= s_llr_tlast;
    end
  end

  // desc_pop is formed again from copies of the arming flops, so that its
  // gate drives the port alone. load_start comes with the first array write.
  (* keep *) logic pop_port_q;
  (* keep *) logic pop_held_q;
  logic load_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_port_q   <= 1'b0;
      pop_held_q   <= 1'b0;
      load_start_q <= 1'b0;
    end else begin
      pop_port_q   <= can_start_next && !held_valid_next;
      pop_held_q   <= can_start_next && held_valid_next;
      load_start_q <= start_beat;
    end
  end

  assign desc_pop   = pop_held_q || (pop_port_q && s_llr_tvalid && s_llr_tuser);
  assign load_start = load_start_q;

  // position of the beat
  logic [BEAT_W-1:0] current_beat;
  logic current_first_line;
  pos_t current_row;
  plane_t current_plane;
  flat_row_t current_flat;
  logic line_last;
  logic block_last;
  logic half_beat;
  logic block_idle;

  assign block_idle = state_q != INTAKE_BLOCK && state_q != INTAKE_FILL;

  vx_formatter_position u_position (
      .clk(clk),
      .rst_n(rst_n),
      .desc_row_code(desc.row_code),
      .desc_row_short(desc.row_short),
      .desc_col_code(desc.col_code),
      .desc_col_short(desc.col_short),
      .desc_depth_en(desc.depth_en),
      .desc_depth_code(desc.depth_code),
      .desc_depth_short(desc.depth_short),
      .desc_stride(desc.stride),
      .desc_stride_planes(desc.stride_planes),
      .desc_offset(desc.offset),
      .desc_offset_planes(desc.offset_planes),
      .desc_row_only(desc.row_only),
      .row_map(block_desc_q.row_map),
      .block_waiting(state_q == INTAKE_WAIT_START),
      .block_idle(block_idle),
      .start_beat(start_beat),
      .advance(advance),
      .beat(current_beat),
      .first_line(current_first_line),
      .row(current_row),
      .plane(current_plane),
      .flat_row(current_flat),
      .line_last(line_last),
      .block_last(block_last),
      .half_beat(half_beat)
  );

  // The row map of the block is also the map of the row pick, which needs
  // the head's map in the cycle of the start beat. The map therefore follows
  // the head between blocks, from the cycle of load_done on, and holds during
  // the block and its checks. Its assignment comes last and overrides the
  // capture at the start, so that the stream does not enable its flops.
  logic map_follows;

  assign map_follows = block_idle && (state_q != INTAKE_FINISH || checks_done);

  always_ff @(posedge clk) begin
    if (start_beat) begin
      block_desc_q <= desc;
      buffer_q <= load_buffer;
    end
    block_desc_q.row_map <= map_follows ? desc.row_map : block_desc_q.row_map;
  end

  // framing
  always_comb begin
    state_next = state_q;
    case (state_q)
      INTAKE_RESET: state_next = INTAKE_WAIT_START;
      INTAKE_WAIT_START: begin
        if (start_beat) begin
          state_next = beat_last ? INTAKE_FILL : INTAKE_BLOCK;
        end
      end
      INTAKE_BLOCK: begin
        if (marker_cut) begin
          state_next = INTAKE_FILL;
        end else if (block_beat && block_last) begin
          state_next = INTAKE_FINISH;
        end else if (block_beat && s_llr_tlast) begin
          state_next = INTAKE_FILL;
        end
      end
      INTAKE_FILL: begin
        if (block_last) begin
          state_next = INTAKE_FINISH;
        end
      end
      // the next block starts only after load_done, so the checks need one
      // set of state
      INTAKE_FINISH: begin
        if (checks_done) begin
          state_next = INTAKE_WAIT_START;
        end
      end
      default: state_next = INTAKE_WAIT_START;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= INTAKE_RESET;
      framing_error_q <= 1'b0;
    end else begin
      state_q <= state_next;
      if (start_beat) begin
        framing_error_q <= beat_last;
      end else if (marker_cut || (block_beat && (s_llr_tlast != block_last))) begin
        framing_error_q <= 1'b1;
      end
    end
  end

  // lane conversion
  llr_t [LANES_IN-1:0] beat_llr;
  logic [LANES_IN-1:0] beat_erased;
  logic [LANES_IN-1:0] beat_hard;
  logic [LANES_IN-1:0] hint_mask;
  logic [LANES_IN-1:0] beat_hinted;

  // upper lanes past the end of an odd line are dropped with their flags
  logic [LANES_IN-1:0] lane_ignored;

  always_comb begin
    for (int k = 0; k < LANES_IN; k++) begin
      lane_ignored[k] = half_beat && k >= LANES_IN / 2;
      beat_erased[k] = !lane_ignored[k]
          && (fill_beat || beat_data[IN_LANE_W*k+IN_SOFT_W] || hint_mask[k]);
      beat_hinted[k] = hint_mask[k] && !fill_beat && !beat_data[IN_LANE_W*k+IN_SOFT_W];
      beat_llr[k] = lane_llr(beat_erased[k] || lane_ignored[k], beat_data[IN_LANE_W*k+:IN_SOFT_W]);
      beat_hard[k] = beat_llr[k][LLR_W-1];
    end
  end

  // array write
  logic write_valid_q;
  logic [BEAT_W-1:0] write_beat_q;
  pos_t write_row_q;
  plane_t write_plane_q;
  flat_row_t write_flat_q;
  // The array port has row and decision registers of its own, away from the
  // load checks. The checks keep their own decisions too, which synthesis
  // would otherwise take from the sign bits of array_load_llr.
  (* keep *) plane_t array_plane_q;
  (* keep *) flat_row_t array_row_q;
  (* keep *) logic [LANES_IN-1:0] array_hard_q;
  llr_t [LANES_IN-1:0] write_llr_q;
  (* keep *) logic [LANES_IN-1:0] write_hard_q;
  logic [LANES_IN-1:0] write_erased_q;
  logic [LANES_IN-1:0] write_hinted_q;
  logic write_first_line_q;
  logic write_line_first_q;
  logic write_line_last_q;
  logic write_block_first_q;
  logic write_block_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      write_beat_q <= current_beat;
      write_row_q <= current_row;
      write_plane_q <= current_plane;
      write_flat_q <= current_flat;
      array_plane_q <= current_plane;
      array_row_q <= current_flat;
      write_llr_q <= beat_llr;
      write_hard_q <= beat_hard;
      array_hard_q <= beat_hard;
      write_erased_q <= beat_erased;
      write_hinted_q <= beat_hinted;
      write_first_line_q <= current_first_line;
      write_line_first_q <= current_beat == '0;
      write_line_last_q <= line_last;
      write_block_first_q <= start_beat;
      write_block_last_q <= block_last;
    end
  end

  assign array_load_req = '{
          valid: write_valid_q,
          buffer: buffer_q,
          row_code: block_desc_q.row_code,
          row_short: block_desc_q.row_short,
          col_code: block_desc_q.col_code,
          col_short: block_desc_q.col_short,
          plane: array_plane_q,
          row: array_row_q,
          beat: write_beat_q
      };
  assign array_load_llr = write_llr_q;
  assign array_load_hard = array_hard_q;

  // hint list and lane masks
  logic block_waiting;
  logic block_armed;
  logic block_finishing;
  logic hint_framing;
  logic hint_mismatch;
  tag_t hint_list_tag;
  hint_record_t [HINT_RECORDS-1:0] hint_records;
  logic [HINT_RECORDS-1:0] hint_record_valid;
  logic [BLOCK_COUNT_W-1:0] hinted_count;

  assign block_waiting = state_q == INTAKE_WAIT_START;
  assign block_armed = port_start_q || held_start_q;
  assign block_finishing = state_q == INTAKE_FINISH;

  vx_formatter_hint_intake u_hint_intake (
      .clk(clk),
      .rst_n(rst_n),
      .s_hint_tvalid(s_hint_tvalid),
      .s_hint_tready(s_hint_tready),
      .s_hint_tdata(s_hint_tdata),
      .s_hint_tuser(s_hint_tuser),
      .s_hint_tlast(s_hint_tlast),
      .block_waiting(block_waiting),
      .desc_valid(desc_valid),
      .desc_hint_en(desc.hint_en),
      .desc_tag(desc.tag),
      .block_started(load_start_q),
      .block_loaded(checks_done),
      .list_resolved(hint_resolved),
      .list_framing(hint_framing),
      .list_mismatch(hint_mismatch),
      .list_tag(hint_list_tag),
      .records(hint_records),
      .record_valid(hint_record_valid)
  );

  vx_formatter_hint_masks u_hint_masks (
      .clk(clk),
      .rst_n(rst_n),
      .records(hint_records),
      .record_valid(hint_record_valid),
      .desc_row_code(desc.row_code),
      .desc_row_short(desc.row_short),
      .desc_tracks_minus_one(desc.tracks_minus_one),
      .block_idle(block_idle),
      .block_waiting(block_waiting),
      .block_armed(block_armed),
      .block_finishing(block_finishing),
      .beat_advance(advance),
      .beat_mask(hint_mask),
      .count_valid(write_valid_q),
      .count_first(write_block_first_q),
      .count_hinted(write_hinted_q),
      .hinted_count(hinted_count)
  );

  // load-time checks
  vx_formatter_checks u_checks (
      .clk(clk),
      .rst_n(rst_n),
      .row_code(block_desc_q.row_code),
      .col_code(block_desc_q.col_code),
      .row_short(block_desc_q.row_short),
      .col_short(block_desc_q.col_short),
      .row_only(block_desc_q.row_only),
      .row_list(block_desc_q.row_map),
      .depth_en(block_desc_q.depth_en),
      .depth_code(block_desc_q.depth_code),
      .depth_short(block_desc_q.depth_short),
      .beat_valid(write_valid_q),
      .beat_index(write_beat_q),
      .beat_row(write_row_q),
      .beat_plane(write_plane_q),
      .beat_flat(write_flat_q),
      .beat_first_line(write_first_line_q),
      .beat_line_first(write_line_first_q),
      .beat_line_last(write_line_last_q),
      .beat_block_first(write_block_first_q),
      .beat_block_last(write_block_last_q),
      .beat_hard(write_hard_q),
      .beat_erased(write_erased_q),
      .checks_done(checks_done),
      .erasure_count(load_info.erasure_count),
      .erasure_overload(load_info.erasure_overload),
      .row_valid(load_info.row_valid),
      .col_valid(load_info.col_valid),
      .dead_rows(load_info.dead_rows),
      .dead_cols(load_info.dead_cols),
      .fail_planes(load_info.fail_planes),
      .dead_planes(load_info.dead_planes),
      .fail_rows(load_info.fail_rows),
      .fail_cols(load_info.fail_cols),
      .fail_depth(load_info.fail_depth),
      .dead_row_count(load_info.dead_row_count),
      .dead_col_count(load_info.dead_col_count),
      .dead_depth_count(load_info.dead_depth_count)
  );

  assign load_done = checks_done;
  assign load_info.desc = block_desc_q;
  assign load_info.framing_error = framing_error_q;
  assign load_info.hint_framing = block_desc_q.hint_en && hint_framing;
  assign load_info.hint_mismatch = block_desc_q.hint_en && hint_mismatch;
  assign load_info.hinted_count = hinted_count;

`ifndef SYNTHESIS
  logic loading_q;
  logic [BLOCK_COUNT_W-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading_q <= 1'b0;
      written_q <= '0;
    end else begin
      if (load_start) begin
        loading_q <= 1'b1;
      end else if (load_done) begin
        loading_q <= 1'b0;
      end
      if (write_valid_q) begin
        written_q <= write_block_first_q ? BLOCK_COUNT_W'(1) : written_q + 1'b1;
      end
    end
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_llr_tready);

  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_llr_tvalid && !s_llr_tready |=> s_llr_tvalid && $stable(
      s_llr_tdata
  ) && $stable(
      s_llr_tuser
  ) && $stable(
      s_llr_tlast
  ))
  else $error("vx_input_formatter: LLR beat withdrawn or changed while stalled");

  a_held_only_between_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid_q |-> state_q != INTAKE_BLOCK && state_q != INTAKE_RESET);

  a_start_armed_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_start_q || held_start_q |-> state_q == INTAKE_WAIT_START && !(port_start_q && held_start_q)
      && held_start_q == held_valid_q);

  a_pop_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_port_q == port_start_q && pop_held_q == held_start_q);

  a_ready_from_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_llr_tready == (port_start_q || state_q == INTAKE_BLOCK));

  a_ready_within_block :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == INTAKE_BLOCK |-> s_llr_tready);

  a_pop_needs_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop |-> desc_valid);

  a_start_needs_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> load_ready);

  a_start_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> !loading_q);

  a_done_only_when_loading :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> loading_q);

  a_descriptor_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_pop |-> (desc.row_only || desc.stride[0]) && desc.row_code != CODE_RESERVED
      && desc.col_code != CODE_RESERVED && 32'(desc.row_short) <= short_max(
      desc.row_code
  ) && 32'(desc.col_short) <= short_max(
      desc.col_code
  ));

  // row-only blocks ignore the stride and the offset
  a_descriptor_reduced :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_pop && !desc.row_only |-> 32'(desc.offset) < line_n(
      desc.col_code, desc.col_short
  ) && 32'(desc.stride) < line_n(
      desc.col_code, desc.col_short
  ));

  a_depth_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_pop && desc.depth_en |-> !desc.row_only && desc.depth_code != CODE_RESERVED
      && desc.depth_code != CODE_N256 && 32'(desc.depth_short) <= short_max(
      desc.depth_code
  ) && line_n(
      desc.row_code, desc.row_short
  ) * line_n(
      desc.col_code, desc.col_short
  ) * line_n(
      desc.depth_code, desc.depth_short
  ) <= BLOCK_POSITIONS);

  a_row_only_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_pop && desc.row_only |-> desc.row_map != '0 && (desc.row_map >> line_n(
      desc.col_code, desc.col_short
  )) == '0 && !desc.return_en && desc.max_half_iters <= HALF_ITER_W'(1));

  a_start_with_first_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_start == (array_load_req.valid && write_block_first_q));

  a_write_only_when_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_load_req.valid |-> loading_q || load_start);

  // lines of the block, and of a 3D block n_d' n_c'
  int unsigned block_rows;
  int unsigned block_planes;

  assign block_planes = block_desc_q.depth_en ? line_n(
      block_desc_q.depth_code, block_desc_q.depth_short
  ) : 1;
  assign block_rows = block_planes * line_n(block_desc_q.col_code, block_desc_q.col_short);

  a_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_load_req.valid |-> 32'(array_load_req.row) < block_rows
      && 32'(array_load_req.plane) < block_planes);

  // word 2b of every beat lies inside the line
  a_beat_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_load_req.valid |-> 2 * 32'(array_load_req.beat) < line_words(
      array_load_req.row_code, array_load_req.row_short
  ));

  a_hint_mask_inside_line :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> (hint_mask & lane_ignored) == '0);

  a_hints_for_own_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_start && hint_record_valid != '0 |-> block_desc_q.hint_en
      && hint_list_tag == block_desc_q.tag && !hint_mismatch);

  a_hint_mask_from_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && hint_mask != '0 |-> hint_record_valid != '0);

  a_start_after_list :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop && desc.hint_en |-> hint_resolved);

  a_hint_ready_only_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hint_tready |-> state_q == INTAKE_WAIT_START && desc_valid && desc.hint_en
      && !block_armed);

  a_ignored_lanes_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_load_req.valid && write_line_last_q && array_load_req.row_short[0]
      |-> write_hard_q[LANES_IN-1:LANES_IN/2] == '0
      && write_erased_q[LANES_IN-1:LANES_IN/2] == '0);

  // a row loaded twice would mean that the stride is not coprime with the
  // number of lines
  logic [MAX_FLAT_ROWS-1:0] rows_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_loaded_q <= '0;
    end else if (array_load_req.valid && write_line_first_q) begin
      rows_loaded_q <= (write_block_first_q ? '0 : rows_loaded_q) |
          (MAX_FLAT_ROWS'(1) << array_load_req.row);
    end
  end

  a_row_loaded_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_load_req.valid && write_line_first_q && !write_block_first_q
      |-> !rows_loaded_q[array_load_req.row])
  else $error("vx_input_formatter: row %0d loaded twice", array_load_req.row);

  // a row-only block has one line for each listed row
  int unsigned block_lines;

  assign block_lines = block_desc_q.row_only ? $countones(block_desc_q.row_map) : block_rows;

  a_block_fully_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q && write_block_last_q
      |-> 32'(written_q) + 1 == (line_words(
      block_desc_q.row_code, block_desc_q.row_short
  ) + 1) / 2 * block_lines)
  else $error("vx_input_formatter: block of %0d beats", written_q + 1'b1);

  // line i of a row-only block goes to its i-th listed row, and no other
  // word of the buffer is written
  logic [MAX_N-1:0] rows_before;

  assign rows_before = write_block_first_q ? '0 : rows_loaded_q[MAX_N-1:0];

  a_row_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_load_req.valid && block_desc_q.row_only |-> block_desc_q.row_map[array_load_req.row[POS_W-1:0]])
  else $error("vx_input_formatter: row %0d is not in the map", array_load_req.row);

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_load_req.valid && write_line_first_q && block_desc_q.row_only
      |-> (block_desc_q.row_map & ~rows_before & ((MAX_N'(1) << array_load_req.row) - 1'b1)) == '0);

  a_row_only_last_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_load_req.valid && write_line_last_q && block_desc_q.row_only
      |-> write_block_last_q == ((block_desc_q.row_map >> array_load_req.row) == MAX_N'(1)));

  a_done_follows_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q && write_block_last_q |-> !load_done [*5] ##[1:MAX_FLAT_ROWS + 6] load_done);

  // the pick starts from the popped map, which the block keeps until load_done
  logic [MAX_N-1:0] popped_map_q;

  always_ff @(posedge clk) begin
    if (desc_pop) begin
      popped_map_q <= desc.row_map;
    end
  end

  a_map_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_pop |-> block_desc_q.row_map == desc.row_map)
  else $error("vx_input_formatter: row map not taken from the head before the start");

  a_map_held_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading_q || load_start |-> block_desc_q.row_map == popped_map_q)
  else $error("vx_input_formatter: row map changed before load_done");
`endif

endmodule
