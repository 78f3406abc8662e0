module vx_scheduler_regions
  import vx_pkg::*;
#(
    parameter int unsigned LATENCY_W = 8,
    parameter int unsigned STEP_W = 5,
    parameter int unsigned GROUP_W = 4,
    parameter int unsigned MAJOR_W = PLANE_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          read_start,
    input  logic                          half_go,
    input  logic        [     STEP_W-1:0] last_cycle,
    input  logic        [     STEP_W-1:0] last_step,
    input  logic        [    GROUP_W-1:0] last_group,
    input  logic        [    MAJOR_W-1:0] last_major,
    input  logic                          last_group_half,
    input  logic        [  LATENCY_W-1:0] line_latency,
    input  dim_e                          region_dim,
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

  localparam int unsigned NUM_GROUPS = MAX_N / NUM_ENGINES;
  localparam logic [NUM_ENGINES-1:0] LOWER_ENGINES = NUM_ENGINES'({(NUM_ENGINES / 2) {1'b1}});

  // the group search of the package is as wide as the line groups
  if (GROUP_W != LINE_GROUP_W) begin : g_group_check
    $error("vx_scheduler_regions: GROUP_W is %0d, the line groups need %0d", GROUP_W, LINE_GROUP_W);
  end

  // groups that hold a line
  logic [NUM_GROUPS-1:0] line_groups;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_line_group
    assign line_groups[g] = |line_map[NUM_ENGINES*g+:NUM_ENGINES];
  end

  // engines with a line in a group, taken at the start of its slot
  function automatic logic [NUM_ENGINES-1:0] group_lines(logic [MAX_N-1:0] map,
                                                         logic [GROUP_W-1:0] group, logic half);
    return map[NUM_ENGINES*group+:NUM_ENGINES] & (half ? LOWER_ENGINES : '1);
  endfunction

  // A depth slot (major, group) holds the row pair major and the word group,
  // and its beats run over the planes. Row and column slots hold a plane and
  // a group of it, and their beats run over the words.
  function automatic region_t slot_region(dim_e dimension, logic [MAJOR_W-1:0] major,
                                          logic [GROUP_W-1:0] group, logic [STEP_W-1:0] step);
    region_t region;
    region.depth  = dimension == DIM_DEPTH;
    region.column = dimension == DIM_COLUMN;
    if (dimension == DIM_DEPTH) begin
      region.plane = plane_t'(step);
      region.group = 5'(major);
      region.step  = 5'(group);
    end else begin
      region.plane = plane_t'(major);
      region.group = 5'(group);
      region.step  = 5'(step);
    end
    return region;
  endfunction

  // region reads, issued ahead of the engine intake by the array latency
  // The slot counters count slots, and each slot takes the next group that
  // holds a line. Without a row map every group holds one, so slot and
  // group agree.
  logic                                           read_active;
  logic                                           read_beat;
  logic                                           read_first;
  logic                                           read_next;
  logic                                           read_wrap;
  logic [           MAJOR_W-1:0]                  read_major;
  logic [           GROUP_W-1:0]                  read_slot;
  logic [           GROUP_W-1:0]                  read_group;
  logic [           GROUP_W-1:0]                  read_next_group;
  logic [            STEP_W-1:0]                  read_step;
  logic                                           read_last;
  logic                                           read_next_half;
  logic [       NUM_ENGINES-1:0]                  read_lines;
  logic [ARRAY_READ_LATENCY-1:0][NUM_ENGINES-1:0] start_delay;
  logic [ARRAY_READ_LATENCY-1:0][NUM_ENGINES-1:0] beat_delay;

  vx_scheduler_slot_counter #(
      .STEP_W (STEP_W),
      .GROUP_W(GROUP_W),
      .MAJOR_W(MAJOR_W)
  ) u_read_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (read_start),
      .last_cycle(last_cycle),
      .last_step (last_step),
      .last_group(last_group),
      .last_major(last_major),
      .active    (read_active),
      .beat_valid(read_beat),
      .major     (read_major),
      .group     (read_slot),
      .step      (read_step),
      .last_beat (read_last)
  );

  // The line mask is registered with its group, so that the wide map stays
  // off the array port. The groups start again from the lowest when the
  // major index steps to the next plane or row pair.
  assign read_next = read_active && read_step == last_cycle && !read_last;
  assign read_wrap = read_slot == last_group;
  assign read_next_group = read_wrap ? lowest_line_group(
      line_groups
  ) : next_line_group(
      line_groups, read_group
  );
  assign read_next_half = last_group_half && (read_wrap ? last_group == '0 : read_slot + 1'b1 == last_group);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_group <= '0;
      read_lines <= '0;
    end else if (read_start) begin
      read_group <= lowest_line_group(line_groups);
      read_lines <= group_lines(
          line_map, lowest_line_group(line_groups), last_group_half && last_group == '0
      );
    end else if (read_next) begin
      read_group <= read_next_group;
      read_lines <= group_lines(line_map, read_next_group, read_next_half);
    end
  end

  assign read_req.valid = read_beat;
  assign read_first = read_active && read_step == '0;
  assign read_req.region = slot_region(region_dim, read_major, read_group, read_step);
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
  logic                   write_start;
  logic                   write_wait;
  logic [  LATENCY_W-1:0] write_countdown;
  logic                   write_active;
  logic                   write_beat;
  logic                   write_next;
  logic                   write_wrap;
  logic [    MAJOR_W-1:0] write_major;
  logic [    GROUP_W-1:0] write_slot;
  logic [    GROUP_W-1:0] write_group;
  logic [    GROUP_W-1:0] write_next_group;
  logic [     STEP_W-1:0] write_step;
  logic                   write_last;
  logic                   write_next_half;
  logic [NUM_ENGINES-1:0] write_lines;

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

  vx_scheduler_slot_counter #(
      .STEP_W (STEP_W),
      .GROUP_W(GROUP_W),
      .MAJOR_W(MAJOR_W)
  ) u_write_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (write_start),
      .last_cycle(last_cycle),
      .last_step (last_step),
      .last_group(last_group),
      .last_major(last_major),
      .active    (write_active),
      .beat_valid(write_beat),
      .major     (write_major),
      .group     (write_slot),
      .step      (write_step),
      .last_beat (write_last)
  );

  assign write_next = write_active && write_step == last_cycle && !write_last;
  assign write_wrap = write_slot == last_group;
  assign write_next_group = write_wrap ? lowest_line_group(
      line_groups
  ) : next_line_group(
      line_groups, write_group
  );
  assign write_next_half = last_group_half && (write_wrap ? last_group == '0
      : write_slot + 1'b1 == last_group);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_group <= '0;
      write_lines <= '0;
    end else if (write_start) begin
      write_group <= lowest_line_group(line_groups);
      write_lines <= group_lines(
          line_map, lowest_line_group(line_groups), last_group_half && last_group == '0
      );
    end else if (write_next) begin
      write_group <= write_next_group;
      write_lines <= group_lines(line_map, write_next_group, write_next_half);
    end
  end

  assign write_req.valid = write_beat;
  assign write_req.region = slot_region(region_dim, write_major, write_group, write_step);
  assign write_req.ext_copies = write_ext_copies;
  assign write_req.lines = write_lines;

  // lines done after the last write and the last slot's reports
  logic               writes_done;
  logic               reports_done;
  logic [GROUP_W-1:0] report_slot;
  logic [MAJOR_W-1:0] report_major;
  logic               report_wrap;

  assign report_wrap = report_slot == last_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_done  <= 1'b0;
      reports_done <= 1'b0;
      report_slot  <= '0;
      report_major <= '0;
    end else if (half_go) begin
      writes_done  <= 1'b0;
      reports_done <= 1'b0;
      report_slot  <= '0;
      report_major <= '0;
    end else begin
      if (write_last) begin
        writes_done <= 1'b1;
      end
      if (report_valid != '0) begin
        if (report_wrap && report_major == last_major) begin
          reports_done <= 1'b1;
        end else if (report_wrap) begin
          report_slot  <= '0;
          report_major <= report_major + 1'b1;
        end else begin
          report_slot <= report_slot + 1'b1;
        end
      end
    end
  end

  assign lines_done = writes_done && reports_done;
  assign busy = read_active || write_wait || write_active;

`ifndef SYNTHESIS
  // engine timing
  // engine 0 alone is seen here, and it can be idle in a group of a row map
  a_write_matches_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_out_valid == (write_req.valid && write_lines[0]))
  else $error("vx_scheduler_regions: region write not aligned with the engine output");

  // only the engines that were given a line report, and they report together
  logic [    GROUP_W-1:0] report_group;
  logic [NUM_ENGINES-1:0] reporting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_group <= '0;
    end else if (half_go) begin
      report_group <= lowest_line_group(line_groups);
    end else if (report_valid != '0) begin
      report_group <= report_wrap ? lowest_line_group(line_groups) :
          next_line_group(line_groups, report_group);
    end
  end

  assign reporting = group_lines(line_map, report_group, last_group_half && report_wrap);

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

  a_depth_all_engines :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_req.valid && read_req.region.depth |-> read_lines == '1)
      and (write_req.valid && write_req.region.depth |-> write_lines == '1))
  else $error("vx_scheduler_regions: depth slot with an idle engine");

  a_reports_in_lines :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid != '0 |-> !reports_done)
  else $error("vx_scheduler_regions: engine report past the last slot");

  a_writes_follow_reads :
  assert property (@(posedge clk) disable iff (!rst_n) read_last |-> write_wait || write_active)
  else $error("vx_scheduler_regions: last read without pending writes");

  a_write_slot_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_req.valid && read_req.valid |-> {write_major, write_slot} < {read_major, read_slot})
  else $error("vx_scheduler_regions: region write ahead of its read");

  a_no_read_write_overlap_between_halves :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !write_active && !write_wait)
  else $error("vx_scheduler_regions: half-iteration started before the last write");
`endif

endmodule
