module vx_convergence_reports
  import vx_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  dim_e                             dimension,
    input  logic         [              1:0] last_group,
    input  logic         [  NUM_ENGINES-1:0] report_valid,
    input  line_report_t [  NUM_ENGINES-1:0] report,
    output logic                             report_captured,
    output logic         [  NUM_ENGINES-1:0] report_present,
    output logic         [  NUM_ENGINES-1:0] report_codeword,
    output logic                             busy,
    output logic         [BLOCK_COUNT_W-1:0] corrected_sum,
    output line_count_t                      fail_count,
    output logic         [     MAX_3D_N-1:0] fail_map,
    output logic         [   MAX_PLANES-1:0] fail_planes
);

  localparam int unsigned PARTIAL_W = COUNT_W + 2;
  localparam int unsigned REPORT_SUM_W = COUNT_W + 4;

  logic                                   report_any;
  logic [ NUM_ENGINES-1:0][  COUNT_W-1:0] report_counted;
  logic [ NUM_ENGINES-1:0][  COUNT_W-1:0] report_diff;
  logic                                   partial_valid;
  logic [             3:0][PARTIAL_W-1:0] partial_sum;
  logic                                   report_sum_valid;
  logic [REPORT_SUM_W-1:0]                report_sum;

  assign report_any = report_valid != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_captured  <= 1'b0;
      partial_valid    <= 1'b0;
      report_sum_valid <= 1'b0;
    end else begin
      report_captured  <= report_any;
      partial_valid    <= report_captured;
      report_sum_valid <= partial_valid;
    end
  end

  // Engines without a line, past a half-empty group or of an unlisted row,
  // send no report. Their reports are captured as they are and left out
  // after the capture register, to keep the masking off the engine's report
  // port.
  always_ff @(posedge clk) begin
    if (report_any) begin
      report_present <= report_valid;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        report_codeword[e] <= report[e].codeword;
        report_diff[e]     <= report[e].diff_count;
      end
    end
    if (report_captured) begin
      for (int q = 0; q < 4; q++) begin
        partial_sum[q] <= PARTIAL_W'(report_counted[4*q]) + PARTIAL_W'(report_counted[4*q+1])
            + PARTIAL_W'(report_counted[4*q+2]) + PARTIAL_W'(report_counted[4*q+3]);
      end
    end
    if (partial_valid) begin
      report_sum <= REPORT_SUM_W'(partial_sum[0]) + REPORT_SUM_W'(partial_sum[1])
          + REPORT_SUM_W'(partial_sum[2]) + REPORT_SUM_W'(partial_sum[3]);
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      report_counted[e] = report_present[e] ? report_diff[e] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_sum <= '0;
    end else if (clear) begin
      corrected_sum <= '0;
    end else if (report_sum_valid) begin
      corrected_sum <= corrected_sum + BLOCK_COUNT_W'(report_sum);
    end
  end

  assign busy = report_captured || partial_valid || report_sum_valid;

  // failing lines of a 3D half-iteration, by plane and group of the slot
  logic [NUM_ENGINES-1:0] report_fail;
  logic [            1:0] slot_group;
  logic [    PLANE_W-1:0] slot_plane;

  assign report_fail = report_present & ~report_codeword;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_group  <= '0;
      slot_plane  <= '0;
      fail_count  <= '0;
      fail_map    <= '0;
      fail_planes <= '0;
    end else if (clear) begin
      slot_group  <= '0;
      slot_plane  <= '0;
      fail_count  <= '0;
      fail_map    <= '0;
      fail_planes <= '0;
    end else if (report_captured) begin
      fail_count <= fail_count + line_count_t'($countones(report_fail));
      if (dimension != DIM_DEPTH) begin
        fail_map <= fail_map | (MAX_3D_N'(report_fail) << {slot_group, 4'b0000});
        fail_planes[slot_plane] <= fail_planes[slot_plane] || report_fail != '0;
      end
      slot_group <= slot_group == last_group ? '0 : slot_group + 1'b1;
      if (slot_group == last_group) begin
        slot_plane <= slot_plane + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !busy)
  else $error("vx_convergence_reports: reports cleared with a report in flight");
`endif

endmodule
