module vx_metric_table
  import vx_pkg::*;
  import vx_engine_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               clear_valid,
    input  logic    [           GROUP_W-1:0]                   clear_group,
    input  words_t                                             clear_words,
    input  logic    [                   1:0]                   update_valid,
    input  logic    [                   1:0][TABLE_ADDR_W-1:0] update_addr,
    input  metric_t                                            update_metric,
    input  logic    [           GROUP_W-1:0]                   read_group,
    input  logic    [GROUP_POS_W-LANE_W-1:0]                   read_word,
    output metric_t [             LANES-1:0]                   read_data
);

  localparam int unsigned MAX_LINE_GROUPS = MAX_N / GROUP_SIZE;

  metric_t entry[TABLE_ENTRIES];

  // groups past the ring are never addressed, so their reads give no metric
  function automatic metric_t read_entry(logic [TABLE_ADDR_W-1:0] addr,
                                         metric_t table_entry[TABLE_ENTRIES]);
    metric_t value;
    value = NO_METRIC;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (addr[TABLE_ADDR_W-1:GROUP_POS_W] == GROUP_W'(g)) begin
        value = table_entry[g*GROUP_SIZE+int'(addr[GROUP_POS_W-1:0])];
      end
    end
    return value;
  endfunction

  // groups of a new line
  logic [NUM_GROUPS-1:0] clear_mask;

  always_comb begin
    clear_mask = '0;
    for (int i = 0; i < MAX_LINE_GROUPS; i++) begin
      logic [GROUP_W:0] group;
      group = {1'b0, clear_group} + (GROUP_W + 1)'(i);
      if (group >= (GROUP_W + 1)'(NUM_GROUPS)) begin
        group = group - (GROUP_W + 1)'(NUM_GROUPS);
      end
      if (clear_valid && GROUP_W'(i) < line_groups(clear_words)) begin
        clear_mask[group[GROUP_W-1:0]] = 1'b1;
      end
    end
  end

  // read half of the update
  logic [1:0] write_valid;
  logic [1:0][TABLE_ADDR_W-1:0] write_addr;
  metric_t [1:0] write_old;
  metric_t write_metric;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= '0;
    end else begin
      write_valid <= update_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid != '0) begin
      write_addr   <= update_addr;
      write_metric <= update_metric;
      for (int c = 0; c < 2; c++) begin
        write_old[c] <= read_entry(update_addr[c], entry);
      end
    end
  end

  // write half, with the writes of the previous cycle forwarded
  // The read of an update misses the write of the update just before it, so
  // that write is folded in here. Every write is a minimum, so folding in any
  // matching write is exact.
  logic [1:0] last_valid;
  logic [1:0][TABLE_ADDR_W-1:0] last_addr;
  metric_t [1:0] last_value;
  metric_t [1:0] write_value;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      write_value[c] = write_old[c] < write_metric ? write_old[c] : write_metric;
      for (int f = 0; f < 2; f++) begin
        if (last_valid[f] && last_addr[f] == write_addr[c] && last_value[f] < write_value[c]) begin
          write_value[c] = last_value[f];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= '0;
    end else begin
      last_valid <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid != '0) begin
      last_addr  <= write_addr;
      last_value <= write_value;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (clear_mask[g]) begin
        for (int i = 0; i < GROUP_SIZE; i++) begin
          entry[g*GROUP_SIZE+i] <= NO_METRIC;
        end
      end
    end
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      for (int c = 0; c < 2; c++) begin
        if (write_valid[c] && write_addr[c] == TABLE_ADDR_W'(i)) begin
          entry[i] <= write_value[c];
        end
      end
    end
  end

  // word read for the competitor stage
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      read_data[l] = read_entry({read_group, read_word, LANE_W'(l)}, entry);
    end
  end

`ifndef SYNTHESIS
  a_update_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid[0] |-> update_addr[0] < TABLE_ADDR_W'(TABLE_ENTRIES));

  a_updates_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid == 2'b11 |-> update_addr[0] != update_addr[1]);

  a_clear_apart_from_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_valid && write_valid[0] |-> !clear_mask[write_addr[0][TABLE_ADDR_W-1:GROUP_POS_W]])
  else $error("vx_engine: minimum table cleared under a pending update");
`endif

endmodule
