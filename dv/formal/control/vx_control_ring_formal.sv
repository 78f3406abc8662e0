module vx_control_ring_formal (
    input logic clk,
    input logic load_start_request,
    input logic load_done_request,
    input logic decide_request,
    input logic done_request,
    input logic unload_done_request
);

  import vx_pkg::*;

  // tags count modulo four, which is enough to see a block of a ring of
  // three lost, repeated or out of order
  localparam int unsigned COUNT_W = 2;

  // reset in the first cycle, as an edge in simulation
`ifdef SYNTHESIS
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end
`else
  logic rst_n;

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
  end
`endif

  logic                         load_ready;
  logic       [            1:0] load_buffer;
  logic                         load_start;
  logic                         load_done;
  load_info_t                   load_info;
  logic                         unload_ready;
  logic       [            1:0] unload_buffer;
  dec_desc_t                    unload_desc;
  status_t                      unload_status;
  logic                         unload_done;
  logic       [            1:0] decode_buffer;
  code_e                        decode_row_code;
  short_t                       decode_row_short;
  code_e                        decode_col_code;
  short_t                       decode_col_short;
  logic                         read_valid;
  region_t                      read_region;
  logic                         read_ext_enable;
  logic                         read_ext_copy;
  logic                         write_valid;
  region_t                      write_region;
  logic                         write_ext_enable;
  logic                         write_ext_copy;
  logic       [NUM_ENGINES-1:0] line_start;
  half_cfg_t                    line_cfg;
  logic       [NUM_ENGINES-1:0] engine_in_valid;
  logic                         block_start;
  load_info_t                   block_info;
  logic                         half_start;
  logic       [HALF_ITER_W-1:0] half_index;
  logic                         half_end;
  logic                         decision_valid;
  logic                         block_done;
  status_t                      block_status;

  // input unit: one block at a time, tagged in load order
  logic                         loading = 1'b0;
  logic       [    COUNT_W-1:0] load_count = '0;
  logic       [            2:0] in_flight = '0;

  assign load_start = rst_n && load_start_request && load_ready && !loading;
  assign load_done  = rst_n && load_done_request && loading;

  always_comb begin
    load_info = '0;
    load_info.desc.tag = tag_t'(load_count);
    load_info.desc.row_code = CODE_N64;
    load_info.desc.col_code = CODE_N64;
    load_info.desc.p = 3'd3;
    load_info.desc.reduced_p = 3'd3;
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      loading <= 1'b1;
    end
    if (load_done) begin
      loading    <= 1'b0;
      load_count <= load_count + 1'b1;
    end
  end

  // controller: every block stops after a free delay
  logic    deciding = 1'b0;
  logic    finishing = 1'b0;
  status_t finished_status;

  assign decision_valid = deciding && decide_request;
  assign block_done = (finishing || decision_valid) && done_request;

  always_comb begin
    finished_status = '0;
    finished_status.tag = block_info.desc.tag;
  end

  assign block_status = finished_status;

  always_ff @(posedge clk) begin
    if (block_start) begin
      deciding <= 1'b1;
    end else if (decision_valid) begin
      deciding <= 1'b0;
    end
    if (block_done) begin
      finishing <= 1'b0;
    end else if (decision_valid) begin
      finishing <= 1'b1;
    end
  end

  // output unit
  logic [COUNT_W-1:0] unload_count = '0;
  logic [COUNT_W-1:0] decode_count = '0;
  logic [COUNT_W-1:0] done_count = '0;

  assign unload_done = rst_n && unload_done_request && unload_ready;

  always_ff @(posedge clk) begin
    if (unload_done) begin
      unload_count <= unload_count + 1'b1;
    end
    in_flight <= in_flight + 3'(load_start) - 3'(unload_done);
    if (block_start) begin
      decode_count <= decode_count + 1'b1;
    end
    if (block_done) begin
      done_count <= done_count + 1'b1;
    end
  end

  vx_iteration_scheduler u_scheduler (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_ready      (load_ready),
      .load_buffer     (load_buffer),
      .load_start      (load_start),
      .load_done       (load_done),
      .load_info       (load_info),
      .unload_ready    (unload_ready),
      .unload_buffer   (unload_buffer),
      .unload_desc     (unload_desc),
      .unload_status   (unload_status),
      .unload_done     (unload_done),
      .decode_buffer   (decode_buffer),
      .decode_row_code (decode_row_code),
      .decode_row_short(decode_row_short),
      .decode_col_code (decode_col_code),
      .decode_col_short(decode_col_short),
      .read_valid      (read_valid),
      .read_region     (read_region),
      .read_ext_enable (read_ext_enable),
      .read_ext_copy   (read_ext_copy),
      .write_valid     (write_valid),
      .write_region    (write_region),
      .write_ext_enable(write_ext_enable),
      .write_ext_copy  (write_ext_copy),
      .line_start      (line_start),
      .line_cfg        (line_cfg),
      .engine_in_valid (engine_in_valid),
      .engine_out_valid(write_valid),
      .report_valid    ('0),
      .block_start     (block_start),
      .block_info      (block_info),
      .half_start      (half_start),
      .half_index      (half_index),
      .half_end        (half_end),
      .decision_valid  (decision_valid),
      .decision_stop   (1'b1),
      .decision_reduced(1'b0),
      .block_done      (block_done),
      .block_status    (block_status)
  );

  // blocks enter decoding and leave in load order, each exactly once
  logic [COUNT_W-1:0] waiting;
  logic [COUNT_W-1:0] decoded;

  assign waiting = load_count - decode_count;
  assign decoded = done_count - unload_count;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (block_start) begin
        assert (block_info.desc.tag == tag_t'(decode_count));
        assert (decode_count != load_count);
      end
      if (unload_done) begin
        assert (unload_desc.tag == tag_t'(unload_count));
        assert (unload_status.tag == tag_t'(unload_count));
        assert (unload_count != done_count);
      end
      assert (!half_start && !read_valid);

      // counts of the blocks in each part of the ring
      assert (in_flight <= 3'(NUM_BUFFERS));
      assert (decode_count == done_count || decode_count == done_count + 1'b1);
      assert (3'(waiting) + 3'(decoded) + 3'(decode_count != done_count) + 3'(loading)
          == in_flight);
      assert (!deciding || !finishing);
      assert ((deciding || finishing) == (decode_count != done_count));
      assert (!load_ready || in_flight < 3'(NUM_BUFFERS));
      assert (!unload_ready || decoded != '0);
    end
  end

`ifndef SYNTHESIS
  a_decode_in_load_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start |-> block_info.desc.tag == tag_t'(decode_count) && decode_count != load_count);

  a_unload_in_load_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_done |-> unload_desc.tag == tag_t'(unload_count)
      && unload_status.tag == tag_t'(unload_count) && unload_count != done_count);

  a_blocks_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= 3'(NUM_BUFFERS) && 3'(waiting) + 3'(decoded) + 3'(decode_count != done_count)
      + 3'(loading) == in_flight);
`endif

endmodule
