module vx_reliability_sorter (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic                               in_first,
    input  logic                               in_last,
    input  logic         [  vx_pkg::POS_W-4:0] in_beat,
    input  vx_pkg::rel_t [  vx_pkg::LANES-1:0] in_rel,
    output logic                               out_valid,
    output vx_pkg::pos_t [vx_pkg::MAX_LRP-1:0] out_pos,
    output vx_pkg::rel_t [vx_pkg::MAX_LRP-1:0] out_rel
);

  import vx_pkg::*;

  localparam int unsigned BEAT_W = POS_W - 3;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned RANK_W = 4;

  typedef struct packed {
    rel_t rel;
    pos_t pos;
  } entry_t;

  // input register
  logic in_valid_q;
  logic in_first_q;
  logic in_last_q;
  logic [BEAT_W-1:0] in_beat_q;
  rel_t [LANES-1:0] in_rel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      in_first_q <= in_first;
      in_last_q  <= in_last;
      in_beat_q  <= in_beat;
      in_rel_q   <= in_rel;
    end
  end

  // presort of the beat
  // Every lane is ranked against the other seven in parallel. Lanes are
  // distinct, so (rel, lane) keys never tie and every rank is taken once.
  logic [LANES-1:0][RANK_W-1:0] lane_rank;
  entry_t [MAX_LRP-1:0] beat_sorted;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_rank[l] = '0;
      for (int m = 0; m < LANES; m++) begin
        if (m < l && in_rel_q[m] <= in_rel_q[l]) begin
          lane_rank[l] = lane_rank[l] + 1'b1;
        end else if (m > l && in_rel_q[m] < in_rel_q[l]) begin
          lane_rank[l] = lane_rank[l] + 1'b1;
        end
      end
    end

    for (int k = 0; k < MAX_LRP; k++) begin
      beat_sorted[k] = '0;
      for (int l = 0; l < LANES; l++) begin
        if (lane_rank[l] == RANK_W'(k)) begin
          beat_sorted[k] = beat_sorted[k] | entry_t'{
              rel: in_rel_q[l],
              pos: {in_beat_q, LANE_W'(l)}
          };
        end
      end
    end
  end

  logic presort_valid;
  logic presort_first;
  logic presort_last;
  entry_t [MAX_LRP-1:0] presort_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presort_valid <= 1'b0;
    end else begin
      presort_valid <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      presort_first <= in_first_q;
      presort_last  <= in_last_q;
      presort_entry <= beat_sorted;
    end
  end

  // merge into the running five
  // New positions lie above every running position, so a new entry goes
  // first only on a strictly lower reliability. The merged rank of an entry
  // is its index plus the entries of the other list ahead of it.
  entry_t [MAX_LRP-1:0] running;
  entry_t [MAX_LRP-1:0] merged;
  logic [MAX_LRP-1:0][MAX_LRP-1:0] new_before;
  logic [MAX_LRP-1:0][RANK_W-1:0] running_rank;
  logic [MAX_LRP-1:0][RANK_W-1:0] new_rank;

  always_comb begin
    for (int i = 0; i < MAX_LRP; i++) begin
      for (int j = 0; j < MAX_LRP; j++) begin
        new_before[i][j] = presort_entry[j].rel < running[i].rel;
      end
    end

    for (int i = 0; i < MAX_LRP; i++) begin
      running_rank[i] = RANK_W'(i);
      new_rank[i] = RANK_W'(i);
      for (int j = 0; j < MAX_LRP; j++) begin
        running_rank[i] = running_rank[i] + RANK_W'(new_before[i][j]);
        new_rank[i] = new_rank[i] + RANK_W'(!new_before[j][i]);
      end
    end

    for (int k = 0; k < MAX_LRP; k++) begin
      merged[k] = '0;
      for (int i = 0; i < MAX_LRP; i++) begin
        if (running_rank[i] == RANK_W'(k)) begin
          merged[k] = merged[k] | running[i];
        end
        if (new_rank[i] == RANK_W'(k)) begin
          merged[k] = merged[k] | presort_entry[i];
        end
      end
    end

    if (presort_first) begin
      merged = presort_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (presort_valid) begin
      running <= merged;
    end
  end

  // line result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= presort_valid && presort_last;
    end
  end

  always_ff @(posedge clk) begin
    if (presort_valid && presort_last) begin
      for (int k = 0; k < MAX_LRP; k++) begin
        out_pos[k] <= merged[k].pos;
        out_rel[k] <= merged[k].rel;
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned SORTER_LATENCY = 3;

  logic in_line;
  logic [SORTER_LATENCY-1:0] result_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_line <= 1'b0;
    end else if (in_valid) begin
      in_line <= !in_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_owed <= '0;
    end else begin
      result_owed <= {result_owed[SORTER_LATENCY-2:0], in_valid && in_last};
    end
  end

  a_first_opens_line :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (in_first == !in_line));

  a_first_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> in_beat == '0);

  a_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_first |-> in_beat == in_beat_q + 1'b1);

  a_one_result_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_owed[SORTER_LATENCY-1] |-> out_valid);

  a_result_only_for_line :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
      in_valid && in_last, SORTER_LATENCY
  ));

  a_output_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> ({out_rel[0], out_pos[0]} < {out_rel[1], out_pos[1]})
      && ({out_rel[1], out_pos[1]} < {out_rel[2], out_pos[2]})
      && ({out_rel[2], out_pos[2]} < {out_rel[3], out_pos[3]})
      && ({out_rel[3], out_pos[3]} < {out_rel[4], out_pos[4]}));
`endif

endmodule
