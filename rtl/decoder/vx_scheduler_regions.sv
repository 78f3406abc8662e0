module vx_scheduler_regions
  import vx_pkg::*;
#(
    parameter int unsigned LATENCY_W = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          read_start,
    input  logic                          half_go,
    input  logic        [            4:0] last_cycle,
    input  logic        [            4:0] last_step,
    input  logic        [            3:0] last_group,
    input  logic                          last_group_half,
    input  logic        [  LATENCY_W-1:0] line_latency,
    input  logic                          region_column,
    input  logic        [      MAX_N-1:0] line_map,
    input  ext_copies_t                   read_ext_copies,
    input  ext_copies_t                   write_ext_copies,
    output region_req_t                   read_req,
    output logic        [NUM_ENGINES-1:0] line_start,
    output logic        [NUM_ENGINES-1:0] engine_in_valid,
    input  logic                          engine_out_valid,
    input  logic        [NUM_ENGINES-1:0] report_valid,
    output region_req_t                   write_req,
    output logic                          lines_done,
    output logic                          busy
);

  localparam int unsigned GROUP_COUNT_W = 5;
  localparam int unsigned NUM_GROUPS = MAX_N / NUM_ENGINES;
  localparam logic [NUM_ENGINES-1:0] LOWER_ENGINES = NUM_ENGINES'({(NUM_ENGINES / 2) {1'b1}});

  // groups that hold a line
  logic [NUM_GROUPS-1:0] line_groups;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_line_group
    assign line_groups[g] = |line_map[NUM_ENGINES*g+:NUM_ENGINES];
  end

  function automatic logic [3:0] lowest_group(logic [NUM_GROUPS-1:0] groups);
    logic [3:0] group;
    group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (groups[g]) begin
        group = 4'(g);
      end
    end
    return group;
  endfunction

  function automatic logic [3:0] next_group(logic [NUM_GROUPS-1:0] groups, logic [3:0] group);
    logic [3:0] next;
    next = group + 1'b1;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (groups[g] && 4'(g) > group) begin
        next = 4'(g);
      end
    end
    return next;
  endfunction

  // engines with a line in a group, taken at the start of its slot
  function automatic logic [NUM_ENGINES-1:0] group_lines(logic [MAX_N-1:0] map, logic [3:0] group,
                                                         logic half);
    return map[NUM_ENGINES*group+:NUM_ENGINES] & (half ? LOWER_ENGINES : '1);
  endfunction

  // region reads, issued ahead of the engine intake by the array latency
  // The slot counters count slots, and each slot takes the next group that
  // holds a line. Without a row map every group holds one, so slot and
  // group agree.
  logic                                           read_active;
  logic                                           read_beat;
  logic                                           read_first;
  logic                                           read_next;
  logic [                   3:0]                  read_slot;
  logic [                   3:0]                  read_group;
  logic [                   3:0]                  read_next_group;
  logic [                   4:0]                  read_step;
  logic                                           read_last;
  logic                                           read_next_half;
  logic [       NUM_ENGINES-1:0]                  read_lines;
  logic [ARRAY_READ_LATENCY-1:0][NUM_ENGINES-1:0] start_delay;
  logic [ARRAY_READ_LATENCY-1:0][NUM_ENGINES-1:0] beat_delay;

  vx_scheduler_slot_counter u_read_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (read_start),
      .last_cycle(last_cycle),
      .last_step (last_step),
      .last_group(last_group),
      .active    (read_active),
      .beat_valid(read_beat),
      .group     (read_slot),
      .step      (read_step),
      .last_beat (read_last)
  );

  // The line mask is registered with its group, so that the wide map stays
  // off the array port.
  assign read_next = read_active && read_step == last_cycle && !read_last;
  assign read_next_group = next_group(line_groups, read_group);
  assign read_next_half = last_group_half && read_slot + 1'b1 == last_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_group <= '0;
      read_lines <= '0;
    end else if (read_start) begin
      read_group <= lowest_group(line_groups);
      read_lines <= group_lines(
          line_map, lowest_group(line_groups), last_group_half && last_group == '0
      );
    end else if (read_next) begin
      read_group <= read_next_group;
      read_lines <= group_lines(line_map, read_next_group, read_next_half);
    end
  end

  assign read_req.valid = read_beat;
  assign read_first = read_active && read_step == '0;
  assign read_req.region.depth = 1'b0;
  assign read_req.region.column = region_column;
  assign read_req.region.plane = '0;
  assign read_req.region.group = 5'(read_group);
  assign read_req.region.step = read_step;
  assign read_req.ext_copies = read_ext_copies;
  assign read_req.lines = read_lines;

  // Every engine has its own delay line, which leaves an engine without a
  // line idle in its slot. The engine ports stay driven by flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay <= '0;
      beat_delay  <= '0;
    end else begin
      start_delay <= {start_delay[ARRAY_READ_LATENCY-2:0], read_first ? read_lines : '0};
      beat_delay  <= {beat_delay[ARRAY_READ_LATENCY-2:0], read_beat ? read_lines : '0};
    end
  end

  assign line_start = start_delay[ARRAY_READ_LATENCY-1];
  assign engine_in_valid = beat_delay[ARRAY_READ_LATENCY-1];

  // region writes, timed by the engine latency from the first line start
  logic                     write_start;
  logic                     write_wait;
  logic [    LATENCY_W-1:0] write_countdown;
  logic                     write_active;
  logic                     write_beat;
  logic                     write_next;
  logic [              3:0] write_slot;
  logic [              3:0] write_group;
  logic [              3:0] write_next_group;
  logic [              4:0] write_step;
  logic                     write_last;
  logic                     write_next_half;
  logic [  NUM_ENGINES-1:0] write_lines;
  logic                     writes_done;
  logic [GROUP_COUNT_W-1:0] report_count;

  assign write_start = write_wait && write_countdown == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait      <= 1'b0;
      write_countdown <= '0;
    end else if (read_start) begin
      write_wait      <= 1'b1;
      write_countdown <= LATENCY_W'(ARRAY_READ_LATENCY - 1) + line_latency;
    end else if (write_start) begin
      write_wait <= 1'b0;
    end else if (write_wait) begin
      write_countdown <= write_countdown - 1'b1;
    end
  end

  vx_scheduler_slot_counter u_write_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (write_start),
      .last_cycle(last_cycle),
      .last_step (last_step),
      .last_group(last_group),
      .active    (write_active),
      .beat_valid(write_beat),
      .group     (write_slot),
      .step      (write_step),
      .last_beat (write_last)
  );

  assign write_next = write_active && write_step == last_cycle && !write_last;
  assign write_next_group = next_group(line_groups, write_group);
  assign write_next_half = last_group_half && write_slot + 1'b1 == last_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_group <= '0;
      write_lines <= '0;
    end else if (write_start) begin
      write_group <= lowest_group(line_groups);
      write_lines <= group_lines(
          line_map, lowest_group(line_groups), last_group_half && last_group == '0
      );
    end else if (write_next) begin
      write_group <= write_next_group;
      write_lines <= group_lines(line_map, write_next_group, write_next_half);
    end
  end

  assign write_req.valid = write_beat;
  assign write_req.region.depth = 1'b0;
  assign write_req.region.column = region_column;
  assign write_req.region.plane = '0;
  assign write_req.region.group = 5'(write_group);
  assign write_req.region.step = write_step;
  assign write_req.ext_copies = write_ext_copies;
  assign write_req.lines = write_lines;

  // lines done after the last write and the last group's reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_done  <= 1'b0;
      report_count <= '0;
    end else if (half_go) begin
      writes_done  <= 1'b0;
      report_count <= '0;
    end else begin
      if (write_last) begin
        writes_done <= 1'b1;
      end
      if (report_valid != '0) begin
        report_count <= report_count + 1'b1;
      end
    end
  end

  assign lines_done = writes_done && report_count == {1'b0, last_group} + 1'b1;
  assign busy = read_active || write_wait || write_active;

`ifndef SYNTHESIS
  // engine timing
  // engine 0 alone is seen here, and it can be idle in a group of a row map
  a_write_matches_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_out_valid == (write_req.valid && write_lines[0]))
  else $error("vx_scheduler_regions: region write not aligned with the engine output");

  // only the engines that were given a line report, and they report together
  logic [            3:0] report_group;
  logic [NUM_ENGINES-1:0] reporting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_group <= '0;
    end else if (half_go) begin
      report_group <= lowest_group(line_groups);
    end else if (report_valid != '0) begin
      report_group <= next_group(line_groups, report_group);
    end
  end

  assign reporting = group_lines(
      line_map, report_group, last_group_half && report_count == {1'b0, last_group}
  );

  a_reports_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid == '0 || report_valid == reporting)
  else $error("vx_scheduler_regions: engine reports out of lockstep");

  a_idle_engines :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req.valid |-> ##ARRAY_READ_LATENCY engine_in_valid == $past(
      read_lines, ARRAY_READ_LATENCY
  ))
  else $error("vx_scheduler_regions: engine without a line in its group given a beat");

  a_lines_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_req.valid |-> read_lines != '0) and (write_req.valid |-> write_lines != '0))
  else $error("vx_scheduler_regions: region of a group without a line");

  a_reports_in_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid != '0 |-> report_count <= {1'b0, last_group})
  else $error("vx_scheduler_regions: engine report past the last group");

  a_writes_follow_reads :
  assert property (@(posedge clk) disable iff (!rst_n) read_last |-> write_wait || write_active)
  else $error("vx_scheduler_regions: last read without pending writes");

  a_no_read_write_overlap_between_halves :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !write_active && !write_wait)
  else $error("vx_scheduler_regions: half-iteration started before the last write");
`endif

endmodule
