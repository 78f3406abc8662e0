module vx_formatter_hint_intake (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            s_hint_tvalid,
    output logic                                            s_hint_tready,
    input  logic                 [ vx_pkg::AXIS_HINT_W-1:0] s_hint_tdata,
    input  logic                                            s_hint_tuser,
    input  logic                                            s_hint_tlast,
    input  logic                                            block_waiting,
    input  logic                                            desc_valid,
    input  logic                                            desc_hint_en,
    input  vx_pkg::tag_t                                    desc_tag,
    input  logic                                            block_started,
    input  logic                                            block_loaded,
    output logic                                            list_resolved,
    output logic                                            list_framing,
    output logic                                            list_mismatch,
    output vx_pkg::tag_t                                    list_tag,
    output vx_pkg::hint_record_t [vx_pkg::HINT_RECORDS-1:0] records,
    output logic                 [vx_pkg::HINT_RECORDS-1:0] record_valid
);

  import vx_pkg::*;

  typedef enum logic {
    LIST_SEEK,
    LIST_RECORDS
  } list_state_e;

  // the upper bits of a header are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  hint_header_t beat_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_header = hint_header_t'(s_hint_tdata);

  // list state
  list_state_e state_q;
  list_state_e state_next;
  logic ready_q;
  logic ready_next;
  logic resolved_q;
  logic resolved_next;
  logic framing_q;
  logic framing_next;
  logic mismatch_q;
  logic mismatch_next;
  logic [HINT_COUNT_W-1:0] remaining_q;
  logic [HINT_COUNT_W-1:0] remaining_next;

  // header kept after a mismatch or a cut
  logic kept_valid_q;
  logic kept_valid_next;
  tag_t kept_tag_q;
  logic [HINT_COUNT_W-1:0] kept_count_q;
  logic kept_last_q;
  logic keep_beat;

  // beat decisions
  logic list_wanted;
  logic beat_taken;
  logic header_taken;
  logic record_taken;
  logic header_ready;
  tag_t header_tag;
  logic [HINT_COUNT_W-1:0] header_count;
  logic header_last;
  logic header_match;

  assign list_wanted  = block_waiting && desc_valid && desc_hint_en && !resolved_q;
  assign beat_taken   = s_hint_tvalid && ready_q;
  assign header_taken = beat_taken && s_hint_tuser;
  assign record_taken = beat_taken && !s_hint_tuser && state_q == LIST_RECORDS;

  // A kept header is compared with the head descriptor before any beat is
  // taken, so the port stays stalled while one is kept.
  assign header_ready = list_wanted && state_q == LIST_SEEK && (kept_valid_q || header_taken);
  assign header_tag   = kept_valid_q ? kept_tag_q : beat_header.tag;
  assign header_count = kept_valid_q ? kept_count_q : beat_header.count;
  assign header_last  = kept_valid_q ? kept_last_q : s_hint_tlast;
  assign header_match = header_tag == desc_tag;

  always_comb begin
    state_next = state_q;
    resolved_next = resolved_q;
    framing_next = framing_q;
    mismatch_next = mismatch_q;
    remaining_next = remaining_q;
    kept_valid_next = kept_valid_q;
    keep_beat = 1'b0;

    if (block_started) begin
      resolved_next = 1'b0;
    end

    if (header_ready) begin
      if (!header_match) begin
        resolved_next = 1'b1;
        framing_next = 1'b0;
        mismatch_next = 1'b1;
        kept_valid_next = 1'b1;
        keep_beat = !kept_valid_q;
      end else begin
        kept_valid_next = 1'b0;
        mismatch_next = 1'b0;
        remaining_next = header_count;
        framing_next = header_count > HINT_COUNT_W'(HINT_RECORDS)
            || header_last != (header_count == '0);
        if (header_count == '0) begin
          resolved_next = 1'b1;
        end else begin
          state_next = LIST_RECORDS;
        end
      end
    end

    // a marked beat cuts the list and is kept for the next block
    if (state_q == LIST_RECORDS && header_taken) begin
      state_next = LIST_SEEK;
      resolved_next = 1'b1;
      framing_next = 1'b1;
      kept_valid_next = 1'b1;
      keep_beat = 1'b1;
    end

    if (record_taken) begin
      remaining_next = remaining_q - 1'b1;
      if (remaining_q == HINT_COUNT_W'(1)) begin
        state_next = LIST_SEEK;
        resolved_next = 1'b1;
        framing_next = framing_q || !s_hint_tlast;
      end else begin
        framing_next = framing_q || s_hint_tlast;
      end
    end

    ready_next = block_waiting && desc_valid && desc_hint_en && !resolved_next
        && (state_next == LIST_RECORDS || !kept_valid_next);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LIST_SEEK;
      ready_q <= 1'b0;
      resolved_q <= 1'b0;
      framing_q <= 1'b0;
      mismatch_q <= 1'b0;
      remaining_q <= '0;
      kept_valid_q <= 1'b0;
    end else begin
      state_q <= state_next;
      ready_q <= ready_next;
      resolved_q <= resolved_next;
      framing_q <= framing_next;
      mismatch_q <= mismatch_next;
      remaining_q <= remaining_next;
      kept_valid_q <= kept_valid_next;
    end
  end

  // record table
  localparam int unsigned INDEX_W = $clog2(HINT_RECORDS + 1);

  hint_record_t [HINT_RECORDS-1:0] records_q;
  logic [HINT_RECORDS-1:0] record_valid_q;
  logic [INDEX_W-1:0] stored_q;
  tag_t list_tag_q;
  logic record_stored;

  assign record_stored = record_taken && stored_q < INDEX_W'(HINT_RECORDS);

  // The table is cleared once its block has loaded, so a block without hints
  // or with a mismatched header finds it empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= '0;
      stored_q <= '0;
    end else begin
      if (block_loaded) begin
        record_valid_q <= '0;
      end else if (record_stored) begin
        record_valid_q[stored_q[INDEX_W-2:0]] <= 1'b1;
      end
      if (header_ready && header_match) begin
        stored_q <= '0;
      end else if (record_stored) begin
        stored_q <= stored_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_stored) begin
      records_q[stored_q[INDEX_W-2:0]] <= hint_record_t'(s_hint_tdata);
    end
    if (header_ready && header_match) begin
      list_tag_q <= header_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (keep_beat) begin
      kept_tag_q   <= beat_header.tag;
      kept_count_q <= beat_header.count;
      kept_last_q  <= s_hint_tlast;
    end
  end

  assign s_hint_tready = ready_q;
  assign list_resolved = resolved_q;
  assign list_framing = framing_q;
  assign list_mismatch = mismatch_q;
  assign list_tag = list_tag_q;
  assign records = records_q;
  assign record_valid = record_valid_q;

`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_hint_tready);

  a_hint_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hint_tvalid && !s_hint_tready |=> s_hint_tvalid && $stable(
      s_hint_tdata
  ) && $stable(
      s_hint_tuser
  ) && $stable(
      s_hint_tlast
  ))
  else $error("vx_formatter_hint_intake: hint beat withdrawn or changed while stalled");

  a_ready_while_taking :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hint_tready |-> block_waiting && desc_valid && desc_hint_en && !resolved_q
      && (state_q == LIST_RECORDS || !kept_valid_q));

  a_records_only_while_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == LIST_RECORDS |-> list_wanted);

  a_no_list_at_load_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_loaded |-> !list_wanted && state_q == LIST_SEEK);

  a_no_records_after_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolved_q && mismatch_q |-> record_valid_q == '0);

  a_records_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (record_valid_q & (record_valid_q + 1'b1)) == '0 && stored_q <= INDEX_W'(HINT_RECORDS));

  a_resolved_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(block_started && list_wanted));
`endif

endmodule
