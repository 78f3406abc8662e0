module vx_formatter_line_count #(
    parameter int unsigned LINES = 64,
    parameter int unsigned TOTAL_W = $clog2(LINES) + 1,
    parameter int unsigned GROUP_LANES = 16
) (
    input  logic [              LINES-1:0]                        lanes,
    output logic [LINES / GROUP_LANES-1:0][$clog2(GROUP_LANES):0] groups,
    input  logic [LINES / GROUP_LANES-1:0][$clog2(GROUP_LANES):0] sum_groups,
    output logic [            TOTAL_W-1:0]                        total
);

  localparam int unsigned NUM_GROUPS = LINES / GROUP_LANES;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_LANES) + 1;

  // The count takes two steps, the set lanes of every group and then the sum
  // of the groups. A caller that registers the group counts feeds the
  // register to sum_groups, and any other caller connects groups to it.
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      groups[g] = '0;
      for (int k = 0; k < GROUP_LANES; k++) begin
        groups[g] = groups[g] + GROUP_COUNT_W'(lanes[g*GROUP_LANES+k]);
      end
    end
  end

  always_comb begin
    total = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      total = total + TOTAL_W'(sum_groups[g]);
    end
  end

endmodule
