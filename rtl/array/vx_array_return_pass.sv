module vx_array_return_pass (
    input logic clk,
    input logic rst_n,
    // the pass covers every line of its regions
    /* verilator lint_off UNUSEDSIGNAL */
    input vx_pkg::region_req_t request,
    /* verilator lint_on UNUSEDSIGNAL */
    // a block with a return is never row-only
    /* verilator lint_off UNUSEDSIGNAL */
    input vx_pkg::decode_shape_t shape,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [4:0] row_half_group,
    input logic [5:0] row_words,
    input logic plane_pairs,
    input logic [3:0] plane_extra,
    input vx_pkg::bank_addr_t [15:0] row_base,
    input vx_pkg::bank_addr_t [7:0] block_base,
    input vx_pkg::soft_rsp_t [vx_pkg::NUM_EXT_COPIES-1:0] ext_response,
    output vx_pkg::bank_req_t read_req,
    output vx_pkg::bank_req_t write_req,
    output logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES*vx_pkg::LLR_W-1:0] write_words
);

  import vx_pkg::*;

  typedef logic [NUM_BANKS-1:0][LANES-1:0][LLR_W-1:0] soft_words_t;

  // a pass request on its way to the write, with the shape of its block
  typedef struct packed {
    logic       valid;
    plane_t     plane;
    logic [4:0] group;
    logic [4:0] step;
    logic [1:0] read_copy;
    logic [1:0] buffer;
    code_e      row_code;
    short_t     row_short;
    code_e      col_code;
    short_t     col_short;
    logic       depth_en;
    code_e      depth_code;
    short_t     depth_short;
    logic [4:0] row_half_group;
  } pass_stage_t;

  // request register, bank registers, RAM read data, copy register, sum register
  localparam int unsigned READ_STAGE = 0;
  localparam int unsigned DATA_STAGE = 2;
  localparam int unsigned WRITE_STAGE = 4;

  pass_stage_t [WRITE_STAGE:0] stage_q;

  // The pass reads one cycle later than a region read, which lands its write
  // in the RAM exactly ARRAY_PASS_LATENCY cycles after the request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= '{
          valid: request.valid,
          plane: request.region.plane,
          group: request.region.group,
          step: request.region.step,
          read_copy: request.ext_copies,
          buffer: shape.buffer,
          row_code: shape.row_code,
          row_short: shape.row_short,
          col_code: shape.col_code,
          col_short: shape.col_short,
          depth_en: shape.depth_en,
          depth_code: shape.depth_code,
          depth_short: shape.depth_short,
          row_half_group: row_half_group
      };
      for (int s = 1; s <= WRITE_STAGE; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  // Starts of the read and the write regions, registered with the stage
  // they map. The block shape holds while a pass is in flight, so the shape
  // one cycle earlier gives the same start.
  localparam int unsigned ROW_BLOCK_W = FLAT_ROW_W - 4;

  region_t request_region;
  region_t ahead_region;
  logic [ROW_BLOCK_W-1:0] read_row_block_q;
  logic [ROW_BLOCK_W-1:0] write_row_block_q;
  logic read_half_block_q;
  logic write_half_block_q;
  logic [3:0] read_first_bank_q;
  logic [3:0] write_first_bank_q;
  logic [NUM_BANKS-1:0][3:0] read_bank_index_q;
  logic [NUM_BANKS-1:0][3:0] write_bank_index_q;
  logic [NUM_BANKS-1:0][2:0] read_bank_plane_q;
  logic [NUM_BANKS-1:0][2:0] write_bank_plane_q;

  assign request_region = '{
          depth: 1'b0,
          column: 1'b0,
          plane: request.region.plane,
          group: request.region.group,
          step: request.region.step
      };
  assign ahead_region = '{
          depth: 1'b0,
          column: 1'b0,
          plane: stage_q[WRITE_STAGE-1].plane,
          group: stage_q[WRITE_STAGE-1].group,
          step: stage_q[WRITE_STAGE-1].step
      };

  vx_array_region_ahead read_ahead (
      .clk(clk),
      .rst_n(rst_n),
      .region(request_region),
      .plane_pairs(plane_pairs),
      .plane_extra(plane_extra),
      .row_block_q(read_row_block_q),
      .half_block_q(read_half_block_q),
      .first_bank_q(read_first_bank_q),
      .bank_index_q(read_bank_index_q),
      .bank_plane_q(read_bank_plane_q)
  );

  vx_array_region_ahead write_ahead (
      .clk(clk),
      .rst_n(rst_n),
      .region(ahead_region),
      .plane_pairs(plane_pairs),
      .plane_extra(plane_extra),
      .row_block_q(write_row_block_q),
      .half_block_q(write_half_block_q),
      .first_bank_q(write_first_bank_q),
      .bank_index_q(write_bank_index_q),
      .bank_plane_q(write_bank_plane_q)
  );

  // read of the selected copies
  region_t read_region;
  logic [NUM_BANKS-1:0] read_enable;
  bank_addr_t [NUM_BANKS-1:0] read_addr;
  // the read and the write meet the same banks, so the lanes stay in place
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] read_rotation;
  logic [2:0] write_rotation;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_region = '{
          depth: 1'b0,
          column: 1'b0,
          plane: stage_q[READ_STAGE].plane,
          group: stage_q[READ_STAGE].group,
          step: stage_q[READ_STAGE].step
      };

  vx_array_region_banks read_map (
      .region(read_region),
      .lines('1),
      .row_block(read_row_block_q),
      .half_block(read_half_block_q),
      .first_bank(read_first_bank_q),
      .bank_index(read_bank_index_q),
      .bank_plane(read_bank_plane_q),
      .row_words(row_words),
      .row_base(row_base),
      .block_base(block_base),
      .row_half_group(stage_q[READ_STAGE].row_half_group),
      .column_half_group(5'd31),
      .depth_offset('0),
      .bank_enable(read_enable),
      .bank_addr(read_addr),
      .rotation(read_rotation)
  );

  assign read_req = '{
          valid: stage_q[READ_STAGE].valid,
          buffer: stage_q[READ_STAGE].buffer,
          ext_copies: stage_q[READ_STAGE].read_copy,
          enable: read_enable,
          addr: read_addr
      };

  // a copy that is not read counts as zero
  soft_words_t [NUM_EXT_COPIES-1:0] copy_words;
  soft_words_t [NUM_EXT_COPIES-1:0] copy_q;

  for (genvar c = 0; c < NUM_EXT_COPIES; c++) begin : g_copy
    assign copy_words[c] = stage_q[DATA_STAGE].valid && stage_q[DATA_STAGE].read_copy[c] ?
        ext_response[c].rdata : '0;
  end

  always_ff @(posedge clk) begin
    copy_q <= copy_words;
  end

  // saturated sum
  soft_words_t sum_words;
  soft_words_t sum_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_sum
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      llr_t first;
      llr_t second;

      assign first = copy_q[0][b][l];
      assign second = copy_q[1][b][l];
      assign sum_words[b][l] = sat_llr(10'(first) + 10'(second));
    end
  end

  always_ff @(posedge clk) begin
    sum_q <= sum_words;
  end

  // write of the sum at the region of the read
  region_t write_region;
  logic [NUM_BANKS-1:0] write_enable;
  bank_addr_t [NUM_BANKS-1:0] write_addr;

  assign write_region = '{
          depth: 1'b0,
          column: 1'b0,
          plane: stage_q[WRITE_STAGE].plane,
          group: stage_q[WRITE_STAGE].group,
          step: stage_q[WRITE_STAGE].step
      };

  vx_array_region_banks write_map (
      .region(write_region),
      .lines('1),
      .row_block(write_row_block_q),
      .half_block(write_half_block_q),
      .first_bank(write_first_bank_q),
      .bank_index(write_bank_index_q),
      .bank_plane(write_bank_plane_q),
      .row_words(row_words),
      .row_base(row_base),
      .block_base(block_base),
      .row_half_group(stage_q[WRITE_STAGE].row_half_group),
      .column_half_group(5'd31),
      .depth_offset('0),
      .bank_enable(write_enable),
      .bank_addr(write_addr),
      .rotation(write_rotation)
  );

  assign write_req = '{
          valid: stage_q[WRITE_STAGE].valid,
          buffer: stage_q[WRITE_STAGE].buffer,
          ext_copies: '0,
          enable: write_enable,
          addr: write_addr
      };
  assign write_words = sum_q;

  // the request register, the bank registers and the RAM come before the data
  if (NUM_EXT_COPIES != 2 || ARRAY_PASS_LATENCY != WRITE_STAGE + 3) begin : g_latency_check
    $error("vx_array_return_pass: the pipeline differs from ARRAY_PASS_LATENCY");
  end

`ifndef SYNTHESIS
  a_row_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      request.valid |-> !request.region.column && !request.region.depth);

  a_stage_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {stage_q[READ_STAGE].valid, stage_q[WRITE_STAGE].valid}
  ));

  // the registered starts give the addresses of the whole map
  logic [NUM_BANKS-1:0] read_reference_enable;
  bank_addr_t [NUM_BANKS-1:0] read_reference_addr;
  logic [NUM_BANKS-1:0] write_reference_enable;
  bank_addr_t [NUM_BANKS-1:0] write_reference_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] read_reference_rotation;
  logic [2:0] write_reference_rotation;
  /* verilator lint_on UNUSEDSIGNAL */

  vx_array_region_map read_reference (
      .region(read_region),
      .lines('1),
      .row_words(row_words),
      .plane_pairs(plane_pairs),
      .plane_extra(plane_extra),
      .row_base(row_base),
      .block_base(block_base),
      .row_half_group(stage_q[READ_STAGE].row_half_group),
      .column_half_group(5'd31),
      .depth_offset('0),
      .bank_enable(read_reference_enable),
      .bank_addr(read_reference_addr),
      .rotation(read_reference_rotation)
  );

  vx_array_region_map write_reference (
      .region(write_region),
      .lines('1),
      .row_words(row_words),
      .plane_pairs(plane_pairs),
      .plane_extra(plane_extra),
      .row_base(row_base),
      .block_base(block_base),
      .row_half_group(stage_q[WRITE_STAGE].row_half_group),
      .column_half_group(5'd31),
      .depth_offset('0),
      .bank_enable(write_reference_enable),
      .bank_addr(write_reference_addr),
      .rotation(write_reference_rotation)
  );

  a_read_start_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_q[READ_STAGE].valid
      |-> read_enable == read_reference_enable && read_addr == read_reference_addr)
  else $error("vx_array_return_pass: pass read %p mapped off its registered start", read_region);

  a_write_start_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_q[WRITE_STAGE].valid
      |-> write_enable == write_reference_enable && write_addr == write_reference_addr)
  else $error("vx_array_return_pass: pass write %p mapped off its registered start", write_region);

  // the regions of a pass cover the block once, on read and on write
  vx_array_region_check read_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(stage_q[READ_STAGE].valid),
      .region(read_region),
      .lines('1),
      .buffer(stage_q[READ_STAGE].buffer),
      .row_only(1'b0),
      .row_code(stage_q[READ_STAGE].row_code),
      .row_short(stage_q[READ_STAGE].row_short),
      .col_code(stage_q[READ_STAGE].col_code),
      .col_short(stage_q[READ_STAGE].col_short),
      .depth_en(stage_q[READ_STAGE].depth_en),
      .depth_code(stage_q[READ_STAGE].depth_code),
      .depth_short(stage_q[READ_STAGE].depth_short),
      .bank_enable(read_enable),
      .bank_addr(read_addr)
  );

  vx_array_region_check write_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(write_req.valid),
      .region(write_region),
      .lines('1),
      .buffer(stage_q[WRITE_STAGE].buffer),
      .row_only(1'b0),
      .row_code(stage_q[WRITE_STAGE].row_code),
      .row_short(stage_q[WRITE_STAGE].row_short),
      .col_code(stage_q[WRITE_STAGE].col_code),
      .col_short(stage_q[WRITE_STAGE].col_short),
      .depth_en(stage_q[WRITE_STAGE].depth_en),
      .depth_code(stage_q[WRITE_STAGE].depth_code),
      .depth_short(stage_q[WRITE_STAGE].depth_short),
      .bank_enable(write_enable),
      .bank_addr(write_addr)
  );

  a_pass_not_row_only :
  assert property (@(posedge clk) disable iff (!rst_n) request.valid |-> !shape.row_only)
  else $error("vx_array_return_pass: return pass of a row-only block");

  a_pass_every_line :
  assert property (@(posedge clk) disable iff (!rst_n) request.valid |-> &request.lines)
  else $error("vx_array_return_pass: pass request leaves lines out");
`endif

endmodule
