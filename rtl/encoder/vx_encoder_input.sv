module vx_encoder_input (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  s_enc_tvalid,
    output logic                  s_enc_tready,
    input  logic           [63:0] s_enc_tdata,
    input  logic                  s_enc_tuser,
    input  logic                  s_enc_tlast,
    input  logic                  desc_valid,
    input  vx_pkg::code_e         row_code,
    input  vx_pkg::short_t        row_short,
    input  vx_pkg::code_e         col_code,
    input  vx_pkg::short_t        col_short,
    input  logic                  depth_en,
    input  vx_pkg::code_e         depth_code,
    input  vx_pkg::short_t        depth_short,
    input  vx_pkg::tag_t          tag,
    output logic                  desc_pop,
    input  logic                  buffer_free,
    input  logic                  buffer_free_next,
    output logic           [15:0] fifo_bits,
    output logic           [ 6:0] fifo_count,
    output logic           [ 6:0] fifo_count_next,
    input  logic                  take_valid,
    input  logic           [ 4:0] need,
    output logic                  framing_error,
    output vx_pkg::tag_t          framing_tag
);

  localparam int unsigned BEAT_W = 64;
  localparam int unsigned ROOM_W = 16;
  localparam int unsigned FIFO_W = BEAT_W + ROOM_W;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned BITS_W = 17;

  typedef enum logic [1:0] {
    WAIT_START,
    IN_BLOCK,
    FILL
  } input_state_e;

  function automatic logic [vx_pkg::POS_W-1:0] user_count(vx_pkg::code_e code,
                                                          vx_pkg::short_t shortening);
    return vx_pkg::POS_W'(vx_pkg::code_k(code)) - {shortening, 3'b000};
  endfunction

  input_state_e state_q;
  input_state_e state_next;
  logic ready_q;
  logic ready_next;
  logic held_ready_q;
  logic held_ready_next;
  logic pending_valid_q;
  logic pending_valid_next;
  logic [BEAT_W-1:0] pending_data_q;
  logic pending_last_q;
  logic [BITS_W-1:0] remaining_q;
  logic fresh_q;
  logic [vx_pkg::POS_W-1:0] head_row_k_q;
  logic [vx_pkg::POS_W-1:0] head_col_k_q;
  logic [vx_pkg::PLANE_W-1:0] head_planes_q;
  logic [BITS_W-1:0] plane_bits_q;
  logic [vx_pkg::PLANE_W-1:0] planes_left_q;
  vx_pkg::tag_t tag_q;
  logic [FIFO_W-1:0] bits_q;
  logic [COUNT_W-1:0] count_q;

  logic room_with_take;
  logic room_without_take;
  logic space;
  logic start_allowed;
  logic [BEAT_W-1:0] beat_data;
  logic beat_user;
  logic beat_last;
  logic accept;
  logic start;
  logic data_beat;
  logic fill_beat;
  logic [BITS_W-1:0] remaining_next;
  logic [BITS_W-1:0] plane_bits;
  logic plane_end;
  logic expected_last;
  logic [COUNT_W-1:0] append_count;
  logic [BEAT_W-1:0] append_mask;
  logic [BEAT_W-1:0] append_data;
  logic append;
  logic short_block;
  logic long_block;
  logic early_start;

  // bit fifo room for a whole beat after this cycle's take
  // A take is zero or the whole of need. Both outcomes of the fifo are
  // formed from flops, and take_valid only selects between them at the end,
  // because it drives the whole fifo.
  assign room_with_take = count_q <= COUNT_W'(ROOM_W) + COUNT_W'(need);
  assign room_without_take = count_q <= COUNT_W'(ROOM_W);
  assign space = take_valid ? room_with_take : room_without_take;
  assign start_allowed = desc_valid && buffer_free && space;

  // a start beat held back from a cut block goes first
  assign beat_data = pending_valid_q ? pending_data_q : s_enc_tdata;
  assign beat_user = pending_valid_q || s_enc_tuser;
  assign beat_last = pending_valid_q ? pending_last_q : s_enc_tlast;

  assign s_enc_tready = ready_q;

  // a held start beat waits for the fill of the cut block to end
  assign accept = pending_valid_q ? held_ready_q : s_enc_tvalid && ready_q;
  assign start = accept && (state_q == WAIT_START) && beat_user;
  assign early_start = accept && (state_q == IN_BLOCK) && beat_user;
  assign data_beat = start || (accept && (state_q == IN_BLOCK) && !beat_user);
  assign fill_beat = (state_q == FILL) && space;
  assign desc_pop = start;

  // bits of this beat that belong to the block
  // Every block is longer than a beat, so a start beat is never the last. A
  // 3D block counts its bits a plane at a time, so that the start needs no
  // product of three lengths. A beat that ends a plane other than the last
  // carries on into the next plane.
  assign plane_end = (state_q != WAIT_START) && (remaining_q <= BITS_W'(BEAT_W));
  assign expected_last = plane_end && (planes_left_q == '0);
  assign append_count = expected_last ? COUNT_W'(remaining_q) : COUNT_W'(BEAT_W);
  assign append_mask = expected_last ? BEAT_W'((65'd1 << remaining_q[COUNT_W-1:0]) - 65'd1) : '1;
  assign append_data = (state_q == FILL) ? '0 : (beat_data & append_mask);
  assign append = data_beat || fill_beat;

  // The start loads the plane length without the start beat, and the next
  // beat takes off both. A subtract after the start select would sit on the
  // path from s_enc_tvalid, which has no room for it.
  always_comb begin
    if (fresh_q) begin
      remaining_next = remaining_q - BITS_W'(2 * BEAT_W);
    end else if (expected_last) begin
      remaining_next = '0;
    end else if (plane_end) begin
      remaining_next = remaining_q + plane_bits_q - BITS_W'(BEAT_W);
    end else begin
      remaining_next = remaining_q - BITS_W'(BEAT_W);
    end
  end

  assign long_block  = data_beat && expected_last && !beat_last;
  assign short_block = data_beat && !expected_last && beat_last;

  assign plane_bits  = BITS_W'(head_row_k_q) * BITS_W'(head_col_k_q);

  // framing
  always_comb begin
    state_next = state_q;
    case (state_q)
      WAIT_START: begin
        if (start) begin
          state_next = beat_last ? FILL : IN_BLOCK;
        end
      end
      IN_BLOCK: begin
        if (early_start || short_block) begin
          state_next = FILL;
        end else if (data_beat && expected_last) begin
          state_next = WAIT_START;
        end
      end
      default: begin
        if (fill_beat && expected_last) begin
          state_next = WAIT_START;
        end
      end
    endcase

    if (accept && pending_valid_q) begin
      pending_valid_next = 1'b0;
    end else if (early_start) begin
      pending_valid_next = 1'b1;
    end else begin
      pending_valid_next = pending_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WAIT_START;
      pending_valid_q <= 1'b0;
      pending_last_q <= 1'b0;
      pending_data_q <= '0;
      remaining_q <= '0;
      fresh_q <= 1'b0;
      head_row_k_q <= '0;
      head_col_k_q <= '0;
      head_planes_q <= '0;
      plane_bits_q <= '0;
      planes_left_q <= '0;
      tag_q <= '0;
      framing_error <= 1'b0;
      framing_tag <= '0;
    end else begin
      framing_error <= early_start || long_block || short_block;
      if (early_start || long_block || short_block) begin
        framing_tag <= start ? tag : tag_q;
      end

      if (start) begin
        tag_q <= tag;
      end

      pending_valid_q <= pending_valid_next;
      if (early_start) begin
        pending_data_q <= s_enc_tdata;
        pending_last_q <= s_enc_tlast;
      end

      // The block length is multiplied out from flops that follow the queue
      // head, to keep the multiply off the descriptor port. Because tready is
      // registered, a start always had the same head queued in the cycle before.
      head_row_k_q <= user_count(row_code, row_short);
      head_col_k_q <= user_count(col_code, col_short);
      head_planes_q <= depth_en ? vx_pkg::PLANE_W'(user_count(depth_code, depth_short) - 1'b1) : '0;
      if (start) begin
        remaining_q   <= plane_bits;
        fresh_q       <= 1'b1;
        plane_bits_q  <= plane_bits;
        planes_left_q <= head_planes_q;
      end else if (append) begin
        remaining_q <= remaining_next;
        fresh_q <= 1'b0;
        if (plane_end && !expected_last) begin
          planes_left_q <= planes_left_q - 1'b1;
        end
      end

      state_q <= state_next;
    end
  end

  // bit fifo
  // The level with and without a take is formed in full, so take_valid only
  // selects the result. The bits are formed the same way, with the beat
  // placed at the level that the take leaves. A filling block appends zeros,
  // so only its level depends on the space check.
  logic [ FIFO_W-1:0] bits_with_take;
  logic [ FIFO_W-1:0] bits_without_take;
  logic [ FIFO_W-1:0] bits_next;
  logic               append_with_take;
  logic               append_without_take;
  logic [COUNT_W-1:0] count_with_take;
  logic [COUNT_W-1:0] count_without_take;
  logic [COUNT_W-1:0] count_next;

  assign bits_with_take = (bits_q >> need) |
      (data_beat ? FIFO_W'(append_data) << (count_q - COUNT_W'(need)) : '0);
  assign bits_without_take = bits_q | (data_beat ? FIFO_W'(append_data) << count_q : '0);
  assign bits_next = take_valid ? bits_with_take : bits_without_take;

  assign append_with_take = data_beat || ((state_q == FILL) && room_with_take);
  assign append_without_take = data_beat || ((state_q == FILL) && room_without_take);
  assign count_with_take = count_q + (append_with_take ? append_count : '0) - COUNT_W'(need);
  assign count_without_take = count_q + (append_without_take ? append_count : '0);
  assign count_next = take_valid ? count_with_take : count_without_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_q  <= '0;
      count_q <= '0;
    end else begin
      bits_q  <= bits_next;
      count_q <= count_next;
    end
  end

  // registered ready
  // Next cycle's ready needs room for a whole beat even if the row pass takes
  // nothing then. A full beat never leaves that room, so only the last beat
  // of a block, with its remaining bits, can be followed by a ready. Both
  // outcomes of the take are formed from flops and the port, and take_valid
  // selects at the end. The held start beat of a cut block has a ready flop
  // of its own, and tready stays low while it is held. The descriptor seen
  // now stays queued, because only a start pops it and a start never leads
  // back to WAIT_START, so a push shows on tready one cycle later.
  logic port_accept;
  logic port_start;
  logic port_data;
  logic port_early;
  logic next_block_allowed;
  logic [COUNT_W:0] tail_count;
  logic tail_room_with_take;
  logic tail_room_without_take;
  logic ready_with_take;
  logic ready_without_take;
  logic beat_ready_next;

  assign port_accept = s_enc_tvalid && ready_q;
  assign port_start = port_accept && state_q == WAIT_START && s_enc_tuser;
  assign port_data = port_accept && state_q == IN_BLOCK && !s_enc_tuser;
  assign port_early = port_accept && state_q == IN_BLOCK && s_enc_tuser;
  assign next_block_allowed = desc_valid && buffer_free_next;
  assign tail_count = (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(remaining_q);
  assign tail_room_with_take = tail_count <= (COUNT_W + 1)'(ROOM_W) + (COUNT_W + 1)'(need);
  assign tail_room_without_take = tail_count <= (COUNT_W + 1)'(ROOM_W);

  always_comb begin
    case (state_q)
      WAIT_START: begin
        ready_with_take = !port_start && next_block_allowed && room_with_take;
        ready_without_take = !port_start && next_block_allowed && room_without_take;
      end
      IN_BLOCK: begin
        if (port_data) begin
          ready_with_take = expected_last && next_block_allowed && tail_room_with_take;
          ready_without_take = expected_last && next_block_allowed && tail_room_without_take;
        end else begin
          ready_with_take = !port_early && room_with_take;
          ready_without_take = !port_early && room_without_take;
        end
      end
      default: begin
        ready_with_take = expected_last && next_block_allowed && room_with_take
            && tail_room_with_take;
        ready_without_take = expected_last && next_block_allowed && room_without_take
            && tail_room_without_take;
      end
    endcase
  end

  assign beat_ready_next = take_valid ? ready_with_take : ready_without_take;
  assign ready_next = !pending_valid_q && beat_ready_next;
  assign held_ready_next = pending_valid_q && !held_ready_q && beat_ready_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      held_ready_q <= 1'b0;
    end else begin
      ready_q <= ready_next;
      held_ready_q <= held_ready_next;
    end
  end

  assign fifo_bits = bits_q[15:0];
  assign fifo_count = count_q;
  assign fifo_count_next = count_next;

`ifndef SYNTHESIS
  // beats this cycle could take
  logic ready_now;

  always_comb begin
    ready_now = 1'b0;
    if (!pending_valid_q) begin
      case (state_q)
        WAIT_START: ready_now = start_allowed;
        IN_BLOCK: ready_now = space;
        default: ready_now = 1'b0;
      endcase
    end
  end

  take_within_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> COUNT_W'(need) <= count_q)
  else $error("vx_encoder_input: take of %0d bits from %0d", need, count_q);

  fifo_within_width :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(FIFO_W))
  else $error("vx_encoder_input: bit fifo overflow");

  pending_only_between_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid_q |-> state_q != IN_BLOCK)
  else $error("vx_encoder_input: held start beat inside a block");

  held_beat_starts_block :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid_q && accept |-> start)
  else $error("vx_encoder_input: held start beat dropped");

  pop_with_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop |-> desc_valid && buffer_free)
  else $error("vx_encoder_input: block started without a descriptor or buffer");

  start_after_stable_head :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> $past(
      desc_valid
  ) && $stable(
      {row_code, row_short, col_code, col_short, depth_en, depth_code, depth_short}
  ))
  else $error("vx_encoder_input: block started on a descriptor that was not queued before");

  shortening_within_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid |-> 32'(row_short) <= vx_pkg::short_max(
      row_code
  ) && 32'(col_short) <= vx_pkg::short_max(
      col_code
  ) && (!depth_en || 32'(depth_short) <= vx_pkg::short_max(
      depth_code
  )))
  else $error("vx_encoder_input: shortening beyond n/16 queued");

  // every block and plane is longer than two beats, so the start beat is
  // never the last of its plane and a beat spans at most two planes
  fresh_block_long :
  assert property (@(posedge clk) disable iff (!rst_n)
    fresh_q |-> remaining_q > BITS_W'(2 * BEAT_W))
  else $error("vx_encoder_input: block of %0d user bits", remaining_q);

  planes_counted_down :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == WAIT_START |-> planes_left_q == '0)
  else $error("vx_encoder_input: %0d planes left after a block", planes_left_q);

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_enc_tready)
  else $error("vx_encoder_input: s_enc_tready high in reset");

  ready_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_enc_tready |-> ready_now)
  else $error("vx_encoder_input: s_enc_tready high while a beat cannot be taken");

  held_ready_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_ready_q |-> pending_valid_q && state_q == WAIT_START && start_allowed)
  else $error("vx_encoder_input: held start beat taken without a descriptor, buffer or room");

  ready_with_room_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == IN_BLOCK && !pending_valid_q && count_q <= COUNT_W'(ROOM_W) |-> s_enc_tready)
  else $error("vx_encoder_input: s_enc_tready low within a block with room for a beat");

  ready_after_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == WAIT_START && !pending_valid_q && count_q <= COUNT_W'(ROOM_W) && buffer_free
    && $past(
      desc_valid
  ) |-> s_enc_tready)
  else $error("vx_encoder_input: s_enc_tready low one cycle after a descriptor was queued");

  input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_enc_tvalid && !s_enc_tready |=> s_enc_tvalid && $stable(
      {s_enc_tdata, s_enc_tuser, s_enc_tlast}
  ))
  else $error("vx_encoder_input: input beat withdrawn or changed while stalled");
`endif

endmodule
