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

  // region reads, issued ahead of the engine intake by the array latency
  logic                          read_active;
  logic                          read_beat;
  logic                          read_first;
  logic [                   3:0] read_group;
  logic [                   4:0] read_step;
  logic                          read_last;
  logic                          read_half;
  logic [ARRAY_READ_LATENCY-1:0] start_delay;
  logic [ARRAY_READ_LATENCY-1:0] beat_delay;
  logic [ARRAY_READ_LATENCY-1:0] upper_start_delay;
  logic [ARRAY_READ_LATENCY-1:0] upper_beat_delay;

  vx_scheduler_slot_counter u_read_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (read_start),
      .last_cycle(last_cycle),
      .last_step (last_step),
      .last_group(last_group),
      .active    (read_active),
      .beat_valid(read_beat),
      .group     (read_group),
      .step      (read_step),
      .last_beat (read_last)
  );

  assign read_req.valid = read_beat;
  assign read_first = read_active && read_step == '0;
  assign read_half = last_group_half && read_group == last_group;
  assign read_req.region.column = region_column;
  assign read_req.region.group = read_group;
  assign read_req.region.step = read_step;
  assign read_req.ext_copies = read_ext_copies;

  // Engines 8 to 15 have their own delay line, which leaves them without a
  // line in the half-empty last group. Both halves stay driven by flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay       <= '0;
      beat_delay        <= '0;
      upper_start_delay <= '0;
      upper_beat_delay  <= '0;
    end else begin
      start_delay       <= {start_delay[ARRAY_READ_LATENCY-2:0], read_first};
      beat_delay        <= {beat_delay[ARRAY_READ_LATENCY-2:0], read_beat};
      upper_start_delay <= {upper_start_delay[ARRAY_READ_LATENCY-2:0], read_first && !read_half};
      upper_beat_delay  <= {upper_beat_delay[ARRAY_READ_LATENCY-2:0], read_beat && !read_half};
    end
  end

  assign line_start = {
    {(NUM_ENGINES / 2) {upper_start_delay[ARRAY_READ_LATENCY-1]}},
    {(NUM_ENGINES / 2) {start_delay[ARRAY_READ_LATENCY-1]}}
  };
  assign engine_in_valid = {
    {(NUM_ENGINES / 2) {upper_beat_delay[ARRAY_READ_LATENCY-1]}},
    {(NUM_ENGINES / 2) {beat_delay[ARRAY_READ_LATENCY-1]}}
  };

  // region writes, timed by the engine latency from the first line start
  logic                     write_start;
  logic                     write_wait;
  logic [    LATENCY_W-1:0] write_countdown;
  logic                     write_active;
  logic                     write_beat;
  logic [              3:0] write_group;
  logic [              4:0] write_step;
  logic                     write_last;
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
      .group     (write_group),
      .step      (write_step),
      .last_beat (write_last)
  );

  assign write_req.valid = write_beat;
  assign write_req.region.column = region_column;
  assign write_req.region.group = write_group;
  assign write_req.region.step = write_step;
  assign write_req.ext_copies = write_ext_copies;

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
      if (report_valid[0]) begin
        report_count <= report_count + 1'b1;
      end
    end
  end

  assign lines_done = writes_done && report_count == {1'b0, last_group} + 1'b1;
  assign busy = read_active || write_wait || write_active;

`ifndef SYNTHESIS
  // engine timing
  a_write_matches_engine :
  assert property (@(posedge clk) disable iff (!rst_n) write_req.valid == engine_out_valid)
  else $error("vx_scheduler_regions: region write not aligned with the engine output");

  // only the engines that were given a line report, and they report together
  logic [NUM_ENGINES-1:0] reporting;

  assign reporting = last_group_half && report_count == {1'b0, last_group} ?
      {{(NUM_ENGINES / 2) {1'b0}}, {(NUM_ENGINES / 2) {1'b1}}} : '1;

  a_reports_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid == '0 || report_valid == reporting)
  else $error("vx_scheduler_regions: engine reports out of lockstep");

  a_idle_engines :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req.valid && read_half |-> ##ARRAY_READ_LATENCY
      engine_in_valid == {{(NUM_ENGINES / 2) {1'b0}}, {(NUM_ENGINES / 2) {1'b1}}})
  else $error("vx_scheduler_regions: engine without a line in the last group given a beat");

  a_reports_in_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid[0] |-> report_count <= {1'b0, last_group})
  else $error("vx_scheduler_regions: engine report past the last group");

  a_writes_follow_reads :
  assert property (@(posedge clk) disable iff (!rst_n) read_last |-> write_wait || write_active)
  else $error("vx_scheduler_regions: last read without pending writes");

  a_no_read_write_overlap_between_halves :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !write_active && !write_wait)
  else $error("vx_scheduler_regions: half-iteration started before the last write");
`endif

endmodule
