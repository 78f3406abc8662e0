module vx_formatter_hint_masks (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  vx_pkg::hint_record_t [ vx_pkg::HINT_RECORDS-1:0] records,
    input  logic                 [ vx_pkg::HINT_RECORDS-1:0] record_valid,
    input  vx_pkg::code_e                                    desc_row_code,
    input  vx_pkg::short_t                                   desc_row_short,
    input  logic                 [      vx_pkg::TRACK_W-1:0] desc_tracks_minus_one,
    input  logic                                             block_idle,
    input  logic                                             block_waiting,
    input  logic                                             block_armed,
    input  logic                                             block_finishing,
    input  logic                                             beat_advance,
    output logic                 [                     15:0] beat_mask,
    input  logic                                             count_valid,
    input  logic                                             count_first,
    input  logic                 [                     15:0] count_hinted,
    output logic                 [vx_pkg::BLOCK_COUNT_W-1:0] hinted_count
);

  import vx_pkg::*;

  localparam int unsigned LANES_IN = 16;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned LANE_W = $clog2(LANES_IN);

  typedef logic [HINT_L_W-1:0] hint_l_t;

  // lanes of one beat that a record erases, for lane 0 at L0
  function automatic logic [LANES_IN-1:0] record_lanes(hint_l_t first, hint_l_t last, hint_l_t l0);
    logic [HINT_L_W:0] low;
    logic [HINT_L_W:0] high;
    logic low_below;
    logic low_above;
    logic high_below;
    logic high_above;
    logic [LANES_IN-1:0] lanes;
    low = {1'b0, first} - {1'b0, l0};
    high = {1'b0, last} - {1'b0, l0};
    low_below = low[HINT_L_W];
    low_above = !low[HINT_L_W] && low[HINT_L_W-1:LANE_W] != '0;
    high_below = high[HINT_L_W];
    high_above = !high[HINT_L_W] && high[HINT_L_W-1:LANE_W] != '0;
    for (int unsigned k = 0; k < LANES_IN; k++) begin
      lanes[k] = (low_below || (!low_above && LANE_W'(k) >= low[LANE_W-1:0]))
          && !high_below && (high_above || LANE_W'(k) <= high[LANE_W-1:0]);
    end
    return lanes;
  endfunction

  // line and track geometry
  // It follows the head descriptor in every cycle between blocks, so that it
  // is current even for a start in the first cycle of the wait.
  logic [COUNT_W-1:0] line_length_q;
  logic [BEAT_W-1:0] last_beat_q;
  logic odd_words_q;
  logic [TRACK_W-1:0] last_track_q;

  always_ff @(posedge clk) begin
    if (block_idle) begin
      line_length_q <= COUNT_W'(line_n(desc_row_code, desc_row_short));
      last_beat_q   <= BEAT_W'((line_words(desc_row_code, desc_row_short) - 1) >> 1);
      odd_words_q   <= desc_row_short[0];
      last_track_q  <= desc_tracks_minus_one;
    end
  end

  // The counters run one beat ahead of the beat that the port offers. They
  // rest on beat 1 of line 0 between blocks, because a block's start beat
  // takes the mask of beat 0 and moves them on to beat 2.
  logic [BEAT_W-1:0] ahead_beat_q;
  logic [TRACK_W-1:0] ahead_track_q;
  hint_l_t ahead_base_q;
  hint_l_t ahead_l0_q;
  logic ahead_line_last;
  hint_l_t next_base;

  assign ahead_line_last = ahead_beat_q == last_beat_q;
  assign next_base = ahead_base_q + HINT_L_W'(line_length_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_beat_q <= BEAT_W'(1);
      ahead_track_q <= '0;
      ahead_base_q <= '0;
      ahead_l0_q <= HINT_L_W'(LANES_IN);
    end else if (block_finishing) begin
      ahead_beat_q <= BEAT_W'(1);
      ahead_track_q <= '0;
      ahead_base_q <= '0;
      ahead_l0_q <= HINT_L_W'(LANES_IN);
    end else if (beat_advance) begin
      if (!ahead_line_last) begin
        ahead_beat_q <= ahead_beat_q + 1'b1;
        ahead_l0_q   <= ahead_l0_q + HINT_L_W'(LANES_IN);
      end else if (ahead_track_q == last_track_q) begin
        ahead_beat_q <= '0;
        ahead_track_q <= '0;
        ahead_base_q <= next_base;
        ahead_l0_q <= next_base;
      end else begin
        ahead_beat_q <= '0;
        ahead_track_q <= ahead_track_q + 1'b1;
        ahead_l0_q <= ahead_base_q;
      end
    end
  end

  // mask of the next beat
  // Until the start is armed the mask is that of beat 0, whose L0 and track
  // are 0, so the start beat finds its mask in the flop. The mask of beat 0
  // needs no subtraction and is selected after the records, to keep the
  // state decode off the subtractors.
  logic waiting_unarmed;
  logic [LANES_IN-1:0] ahead_mask;
  logic [LANES_IN-1:0] first_mask;
  logic [LANES_IN-1:0] mask_next;
  logic [LANES_IN-1:0] mask_q;

  assign waiting_unarmed = block_waiting && !block_armed;

  always_comb begin
    ahead_mask = '0;
    first_mask = '0;
    for (int unsigned r = 0; r < HINT_RECORDS; r++) begin
      ahead_mask = ahead_mask | (record_lanes(records[r].first, records[r].last, ahead_l0_q) &
                                 {LANES_IN{record_valid[r] && records[r].tracks[ahead_track_q]}});
      first_mask = first_mask | (record_lanes(records[r].first, records[r].last, '0) &
                                 {LANES_IN{record_valid[r] && records[r].tracks[0]}});
    end
    if (ahead_line_last && odd_words_q) begin
      ahead_mask[LANES_IN-1:LANES_IN/2] = '0;
    end
    mask_next = waiting_unarmed ? first_mask : ahead_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (block_finishing) begin
      mask_q <= '0;
    end else if (beat_advance || waiting_unarmed) begin
      mask_q <= mask_next;
    end
  end

  assign beat_mask = mask_q;

  // hinted positions
  logic [BLOCK_COUNT_W-1:0] count_q;
  logic [LANE_W:0] beat_count;

  always_comb begin
    beat_count = '0;
    for (int unsigned k = 0; k < LANES_IN; k++) begin
      beat_count = beat_count + (LANE_W + 1)'(count_hinted[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_valid) begin
      count_q <= (count_first ? '0 : count_q) + BLOCK_COUNT_W'(beat_count);
    end
  end

  assign hinted_count = count_q;

`ifndef SYNTHESIS
  a_armed_only_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) block_armed |-> block_waiting);

  a_waiting_is_idle :
  assert property (@(posedge clk) disable iff (!rst_n) block_waiting || block_finishing |-> block_idle);

  a_no_advance_while_finishing :
  assert property (@(posedge clk) disable iff (!rst_n) !(block_finishing && beat_advance));

  a_start_from_beat_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_waiting |-> ahead_beat_q == BEAT_W'(1) && ahead_track_q == '0
      && ahead_base_q == '0 && ahead_l0_q == HINT_L_W'(LANES_IN));

  a_track_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_track_q <= last_track_q);

  a_no_mask_without_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid == '0 && (beat_advance || waiting_unarmed) |=> mask_q == '0);
`endif

endmodule
