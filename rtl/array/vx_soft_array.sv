module vx_soft_array #(
    parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  vx_pkg::line_req_t                                                  load_req,
    input  logic                  [  vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] load_llr,
    input  logic                  [  vx_pkg::NUM_BANKS-1:0]                    load_hard,
    input  vx_pkg::decode_shape_t                                              decode_shape,
    input  vx_pkg::region_req_t                                                read_req,
    output vx_pkg::engine_in_t    [vx_pkg::NUM_ENGINES-1:0]                    read_data,
    input  vx_pkg::region_req_t                                                write_req,
    input  vx_pkg::engine_out_t   [vx_pkg::NUM_ENGINES-1:0]                    write_data,
    input  vx_pkg::region_req_t                                                pass_req,
    input  vx_pkg::line_req_t                                                  unload_req,
    output logic                  [  vx_pkg::NUM_BANKS-1:0]                    unload_data,
    input  vx_pkg::line_req_t                                                  return_req,
    output logic                  [  vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] return_data
);

  import vx_pkg::*;

  localparam int unsigned DEPTH = 1 << CFG.bank_addr_w;
  localparam int unsigned HALF = NUM_BANKS / 2;

  typedef logic [NUM_BANKS-1:0] bank_mask_t;
  typedef logic [NUM_BANKS-1:0][LANES-1:0][LLR_W-1:0] soft_words_t;
  typedef logic [NUM_BANKS-1:0][LANES-1:0] bit_words_t;
  typedef logic [NUM_ENGINES-1:0][LANES-1:0][LLR_W-1:0] engine_soft_t;
  typedef logic [NUM_ENGINES-1:0][LANES-1:0] engine_bits_t;
  typedef bank_addr_t [NUM_BANKS-1:0] bank_addrs_t;

  // port registers
  /* verilator lint_off UNUSEDSIGNAL */
  line_req_t                                  load_req_q;
  logic          [  NUM_BANKS-1:0][LLR_W-1:0] load_llr_q;
  logic          [  NUM_BANKS-1:0]            load_hard_q;
  decode_shape_t                              decode_shape_q;
  region_req_t                                read_req_q;
  region_req_t                                write_req_q;
  engine_out_t   [NUM_ENGINES-1:0]            write_data_q;
  region_req_t                                pass_req_q;
  line_req_t                                  unload_req_q;
  line_req_t                                  return_req_q;
  /* verilator lint_on UNUSEDSIGNAL */

  vx_array_port_regs port_regs (
      .clk(clk),
      .rst_n(rst_n),
      .load_req(load_req),
      .load_llr(load_llr),
      .load_hard(load_hard),
      .decode_shape(decode_shape),
      .read_req(read_req),
      .write_req(write_req),
      .write_data(write_data),
      .pass_req(pass_req),
      .unload_req(unload_req),
      .return_req(return_req),
      .load_req_q(load_req_q),
      .load_llr_q(load_llr_q),
      .load_hard_q(load_hard_q),
      .decode_shape_q(decode_shape_q),
      .read_req_q(read_req_q),
      .write_req_q(write_req_q),
      .write_data_q(write_data_q),
      .pass_req_q(pass_req_q),
      .unload_req_q(unload_req_q),
      .return_req_q(return_req_q)
  );

  // Half-empty groups, row bases and depth offsets of the decode port, from
  // the block shape. The extra register keeps the shape decode off the
  // request path. It is safe for the half groups and the row bases because
  // the shape holds from block_start to the end of the block, and the first
  // region reaches the port registers at least two cycles after the shape.
  typedef bank_addr_t [LANES-1:0][1:0] depth_offsets_t;

  logic [4:0] row_half_group;
  logic [4:0] column_half_group;
  logic [4:0] row_half_group_q;
  logic [4:0] column_half_group_q;
  depth_offsets_t depth_offset;
  depth_offsets_t depth_offset_q;

  vx_array_half_group row_half (
      .code(decode_shape_q.col_code),
      .shortening(decode_shape_q.col_short),
      .group(row_half_group)
  );

  vx_array_half_group column_half (
      .code(decode_shape_q.row_code),
      .shortening(decode_shape_q.row_short),
      .group(column_half_group)
  );

  // Word offsets of planes 8t+k from plane 8t, for the depth regions. Plane
  // 8t+k starts k n_c'/16 row blocks further on, and on an odd plane of
  // paired planes half a block further, which carries into the next block
  // for rows 8 to 15 of a block (entry 1). The offsets take two register
  // stages, one for the table reads and one for the sums, which is safe
  // because the first depth region comes two half-iterations after the shape.
  localparam int unsigned ROW_BLOCK_W = FLAT_ROW_W - 4;
  localparam int unsigned BLOCK_GROUPS = 1 << (ROW_BLOCK_W - 4);

  logic [5:0] row_words;
  logic [5:0] column_words;
  bank_addr_t [NUM_BANKS-1:0] row_base;
  bank_addr_t [BLOCK_GROUPS-1:0] block_base;
  bank_addr_t pair_offset;
  bank_addr_t half_offset;
  logic [5:0] row_words_q;
  logic [5:0] column_words_q;
  logic [3:0] plane_extra;
  logic [3:0] plane_extra_q;
  bank_addr_t [NUM_BANKS-1:0] row_base_q;
  bank_addr_t [BLOCK_GROUPS-1:0] block_base_q;
  bank_addr_t pair_offset_q;
  bank_addr_t half_offset_q;

  assign row_words = 6'(line_words(decode_shape_q.row_code, decode_shape_q.row_short));
  assign column_words = 6'(line_words(decode_shape_q.col_code, decode_shape_q.col_short));

  // plane multiple select of the region maps, one-hot for 5 to 8 column words
  for (genvar m = 0; m < 4; m++) begin : g_plane_extra
    assign plane_extra[m] = column_words == 6'(5 + m);
  end

  // words ahead of row blocks 0 to 15 and of every sixteenth block
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_row_base
    vx_array_row_base row_base_table (
        .row_code(decode_shape_q.row_code),
        .row_short(decode_shape_q.row_short),
        .row_block(ROW_BLOCK_W'(b)),
        .base(row_base[b])
    );
  end

  for (genvar b = 0; b < BLOCK_GROUPS; b++) begin : g_block_base
    vx_array_row_base block_base_table (
        .row_code(decode_shape_q.row_code),
        .row_short(decode_shape_q.row_short),
        .row_block(ROW_BLOCK_W'(NUM_BANKS * b)),
        .base(block_base[b])
    );
  end

  vx_array_row_base pair_base (
      .row_code(decode_shape_q.row_code),
      .row_short(decode_shape_q.row_short),
      .row_block(ROW_BLOCK_W'(column_words)),
      .base(pair_offset)
  );

  vx_array_row_base half_base (
      .row_code(decode_shape_q.row_code),
      .row_short(decode_shape_q.row_short),
      .row_block(ROW_BLOCK_W'(column_words >> 1)),
      .base(half_offset)
  );

  for (genvar k = 0; k < LANES; k++) begin : g_depth_offset
    localparam int unsigned PAIRS = k / 2;
    localparam bit ODD_PLANE = k % 2 == 1;

    assign depth_offset[k][0] = BANK_ADDR_W'(PAIRS) * pair_offset_q
        + (ODD_PLANE ? half_offset_q : '0);
    assign depth_offset[k][1] = depth_offset[k][0]
        + (ODD_PLANE && column_words_q[0] ? BANK_ADDR_W'(row_words_q) : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_half_group_q    <= '1;
      column_half_group_q <= '1;
      row_words_q         <= '0;
      column_words_q      <= '0;
      plane_extra_q       <= '0;
      row_base_q          <= '0;
      block_base_q        <= '0;
      pair_offset_q       <= '0;
      half_offset_q       <= '0;
      depth_offset_q      <= '0;
    end else begin
      row_half_group_q    <= row_half_group;
      column_half_group_q <= column_half_group;
      row_words_q         <= row_words;
      column_words_q      <= column_words;
      plane_extra_q       <= plane_extra;
      row_base_q          <= row_base;
      block_base_q        <= block_base;
      pair_offset_q       <= pair_offset;
      half_offset_q       <= half_offset;
      depth_offset_q      <= depth_offset;
    end
  end

  // port addressing
  bank_mask_t        load_enable;
  bank_mask_t        load_odd;
  bank_addrs_t       load_addr;
  logic              load_single;
  // the load port needs only the half of the first bank
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [3:0] load_first_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_mask_t        unload_enable;
  bank_addrs_t       unload_addr;
  logic              unload_single;
  logic        [3:0] unload_first_bank;
  bank_mask_t        return_enable;
  bank_addrs_t       return_addr;
  logic              return_single;
  logic        [3:0] return_first_bank;
  bank_mask_t        read_enable;
  bank_addrs_t       read_addr;
  logic        [2:0] read_rotation;
  bank_mask_t        write_enable;
  bank_addrs_t       write_addr;
  logic        [2:0] write_rotation;

  vx_array_beat_map load_map (
      .valid(load_req_q.valid),
      .row(load_req_q.row),
      .plane(load_req_q.plane),
      .beat(load_req_q.beat),
      .row_code(load_req_q.row_code),
      .row_short(load_req_q.row_short),
      .col_code(load_req_q.col_code),
      .col_short(load_req_q.col_short),
      .bank_enable(load_enable),
      .bank_addr(load_addr),
      .single_word(load_single),
      .first_bank(load_first_bank)
  );

  vx_array_beat_map unload_map (
      .valid(unload_req_q.valid),
      .row(unload_req_q.row),
      .plane(unload_req_q.plane),
      .beat(unload_req_q.beat),
      .row_code(unload_req_q.row_code),
      .row_short(unload_req_q.row_short),
      .col_code(unload_req_q.col_code),
      .col_short(unload_req_q.col_short),
      .bank_enable(unload_enable),
      .bank_addr(unload_addr),
      .single_word(unload_single),
      .first_bank(unload_first_bank)
  );

  vx_array_beat_map return_map (
      .valid(return_req_q.valid),
      .row(return_req_q.row),
      .plane(return_req_q.plane),
      .beat(return_req_q.beat),
      .row_code(return_req_q.row_code),
      .row_short(return_req_q.row_short),
      .col_code(return_req_q.col_code),
      .col_short(return_req_q.col_short),
      .bank_enable(return_enable),
      .bank_addr(return_addr),
      .single_word(return_single),
      .first_bank(return_first_bank)
  );

  // Starts of the region requests, formed from the request inputs and
  // registered beside the port registers. The shape decode of this cycle is
  // what the shape registers hold in the next, so a registered start always
  // belongs to the request in the port registers.
  logic [ROW_BLOCK_W-1:0]      read_row_block_q;
  logic [ROW_BLOCK_W-1:0]      write_row_block_q;
  logic                        read_half_block_q;
  logic                        write_half_block_q;
  logic [            3:0]      read_first_bank_q;
  logic [            3:0]      write_first_bank_q;
  logic [  NUM_BANKS-1:0][3:0] read_bank_index_q;
  logic [  NUM_BANKS-1:0][3:0] write_bank_index_q;
  logic [  NUM_BANKS-1:0][2:0] read_bank_plane_q;
  logic [  NUM_BANKS-1:0][2:0] write_bank_plane_q;

  vx_array_region_ahead read_ahead (
      .clk(clk),
      .rst_n(rst_n),
      .region(read_req.region),
      .plane_pairs(column_words[0]),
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
      .region(write_req.region),
      .plane_pairs(column_words[0]),
      .plane_extra(plane_extra),
      .row_block_q(write_row_block_q),
      .half_block_q(write_half_block_q),
      .first_bank_q(write_first_bank_q),
      .bank_index_q(write_bank_index_q),
      .bank_plane_q(write_bank_plane_q)
  );

  vx_array_region_banks read_map (
      .region(read_req_q.region),
      .lines(read_req_q.lines),
      .row_block(read_row_block_q),
      .half_block(read_half_block_q),
      .first_bank(read_first_bank_q),
      .bank_index(read_bank_index_q),
      .bank_plane(read_bank_plane_q),
      .row_words(row_words_q),
      .row_base(row_base_q),
      .block_base(block_base_q),
      .row_half_group(row_half_group_q),
      .column_half_group(column_half_group_q),
      .depth_offset(depth_offset_q),
      .bank_enable(read_enable),
      .bank_addr(read_addr),
      .rotation(read_rotation)
  );

  vx_array_region_banks write_map (
      .region(write_req_q.region),
      .lines(write_req_q.lines),
      .row_block(write_row_block_q),
      .half_block(write_half_block_q),
      .first_bank(write_first_bank_q),
      .bank_index(write_bank_index_q),
      .bank_plane(write_bank_plane_q),
      .row_words(row_words_q),
      .row_base(row_base_q),
      .block_base(block_base_q),
      .row_half_group(row_half_group_q),
      .column_half_group(column_half_group_q),
      .depth_offset(depth_offset_q),
      .bank_enable(write_enable),
      .bank_addr(write_addr),
      .rotation(write_rotation)
  );

  // write words
  soft_words_t  load_llr_words;
  bit_words_t   load_hard_words;
  engine_soft_t write_ext_lanes;
  engine_bits_t write_decision_lanes;
  soft_words_t  write_ext_words;
  bit_words_t   write_decision_words;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_load_word
    assign load_odd[b] = (b >= HALF) ^ load_first_bank[3];
    assign load_llr_words[b] = load_odd[b] ? load_llr_q[LANES+:LANES] : load_llr_q[0+:LANES];
    assign load_hard_words[b] = load_odd[b] ? load_hard_q[LANES+:LANES] : load_hard_q[0+:LANES];
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_write_lane
    assign write_ext_lanes[e] = write_data_q[e].ext;
    assign write_decision_lanes[e] = write_data_q[e].decision;
  end

  vx_array_scatter #(
      .LANE_W(LLR_W)
  ) ext_scatter (
      .column(write_req_q.region.column),
      .depth(write_req_q.region.depth),
      .plane_pairs(decode_shape_q.col_short[0]),
      .rotation(write_rotation),
      .engine_word(write_ext_lanes),
      .bank_word(write_ext_words)
  );

  vx_array_scatter #(
      .LANE_W(1)
  ) decision_scatter (
      .column(write_req_q.region.column),
      .depth(write_req_q.region.depth),
      .plane_pairs(decode_shape_q.col_short[0]),
      .rotation(write_rotation),
      .engine_word(write_decision_lanes),
      .bank_word(write_decision_words)
  );

  // stores
  soft_rsp_t [NUM_BUFFERS-1:0] llr_response;
  bit_rsp_t [NUM_BUFFERS-1:0] decision_response;
  soft_rsp_t [NUM_EXT_COPIES-1:0] ext_response;

  // bank requests of the ports
  bank_req_t load_banks;
  bank_req_t read_banks;
  bank_req_t write_banks;
  bank_req_t unload_banks;
  bank_req_t return_banks;

  assign load_banks = '{
          valid: load_req_q.valid,
          buffer: load_req_q.buffer,
          ext_copies: '0,
          enable: load_enable,
          addr: load_addr
      };
  assign read_banks = '{
          valid: read_req_q.valid,
          buffer: decode_shape_q.buffer,
          ext_copies: read_req_q.ext_copies,
          enable: read_enable,
          addr: read_addr
      };
  assign write_banks = '{
          valid: write_req_q.valid,
          buffer: decode_shape_q.buffer,
          ext_copies: write_req_q.ext_copies,
          enable: write_enable,
          addr: write_addr
      };
  assign unload_banks = '{
          valid: unload_req_q.valid,
          buffer: unload_req_q.buffer,
          ext_copies: '0,
          enable: unload_enable,
          addr: unload_addr
      };
  assign return_banks = '{
          valid: return_req_q.valid,
          buffer: return_req_q.buffer,
          ext_copies: '0,
          enable: return_enable,
          addr: return_addr
      };

  // return pass
  bank_req_t   pass_read_banks;
  bank_req_t   pass_write_banks;
  soft_words_t pass_write_words;

  vx_array_return_pass return_pass (
      .clk(clk),
      .rst_n(rst_n),
      .request(pass_req_q),
      .shape(decode_shape_q),
      .row_half_group(row_half_group_q),
      .row_words(row_words_q),
      .plane_pairs(column_words_q[0]),
      .plane_extra(plane_extra_q),
      .row_base(row_base_q),
      .block_base(block_base_q),
      .ext_response(ext_response),
      .read_req(pass_read_banks),
      .write_req(pass_write_banks),
      .write_words(pass_write_words)
  );

  vx_array_stores #(
      .DEPTH(DEPTH)
  ) stores (
      .clk(clk),
      .rst_n(rst_n),
      .load_req(load_banks),
      .load_llr_words(load_llr_words),
      .load_hard_words(load_hard_words),
      .read_req(read_banks),
      .write_req(write_banks),
      .write_ext_words(write_ext_words),
      .write_decision_words(write_decision_words),
      .pass_read_req(pass_read_banks),
      .pass_write_req(pass_write_banks),
      .pass_write_words(pass_write_words),
      .unload_req(unload_banks),
      .return_req(return_banks),
      .llr_response(llr_response),
      .decision_response(decision_response),
      .ext_response(ext_response)
  );

  // read data to the engines and the output unit
  vx_array_lane_select lane_select (
      .clk(clk),
      .rst_n(rst_n),
      .read_valid(read_req_q.valid),
      .read_column(read_req_q.region.column),
      .read_depth(read_req_q.region.depth),
      .read_plane_pairs(decode_shape_q.col_short[0]),
      .read_rotation(read_rotation),
      .read_ext_copies(read_req_q.ext_copies),
      .decode_buffer(decode_shape_q.buffer),
      .unload_valid(unload_req_q.valid),
      .unload_buffer(unload_req_q.buffer),
      .unload_bank(unload_first_bank),
      .unload_single(unload_single),
      .return_valid(return_req_q.valid),
      .return_buffer(return_req_q.buffer),
      .return_bank(return_first_bank),
      .return_single(return_single),
      .llr_response(llr_response),
      .decision_response(decision_response),
      .ext_response(ext_response),
      .read_data(read_data),
      .unload_data(unload_data),
      .return_data(return_data)
  );

  // the scheduler, the output unit and the return unit time their beats by these
  if (ARRAY_READ_LATENCY != 5 || ARRAY_UNLOAD_LATENCY != 4 || ARRAY_RETURN_LATENCY != 4)
  begin : g_latency_check
    $error("vx_soft_array: read latencies differ from those of vx_pkg");
  end

`ifndef SYNTHESIS
  // buffer roles
  logic decode_valid;

  assign decode_valid = read_req.valid || write_req.valid || pass_req.valid;

  a_load_decode_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_req.valid && decode_valid |-> load_req.buffer != decode_shape.buffer);

  a_load_unload_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_req.valid && unload_req.valid |-> load_req.buffer != unload_req.buffer);

  a_load_return_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_req.valid && return_req.valid |-> load_req.buffer != return_req.buffer);

  a_decode_unload_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_valid && unload_req.valid |-> decode_shape.buffer != unload_req.buffer);

  a_decode_return_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_valid && return_req.valid |-> decode_shape.buffer != return_req.buffer);

  // the output unit and the return unit both work on the buffer in the UNLOAD role
  a_unload_return_same_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_req.valid && return_req.valid |-> unload_req.buffer == return_req.buffer);

  // a region read or write takes at most one extrinsic copy, and never the same one
  a_read_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n) read_req.valid |-> $onehot0(
      read_req.ext_copies
  ));

  a_write_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n) write_req.valid |-> $onehot0(
      write_req.ext_copies
  ));

  a_ext_copies_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req.valid && write_req.valid |-> (read_req.ext_copies & write_req.ext_copies) == '0);

  // Requests in flight, by buffer. A pass request is in flight until its
  // write has reached the RAM, and a region read or write until its data
  // has left the array.
  logic [ARRAY_PASS_LATENCY-1:0] pass_history_valid;
  logic [ARRAY_PASS_LATENCY-1:0][1:0] pass_history_buffer;
  logic [ARRAY_READ_LATENCY-1:0] region_history_valid;
  logic [ARRAY_READ_LATENCY-1:0][1:0] region_history_buffer;
  logic [NUM_BUFFERS-1:0] pass_in_flight;
  logic [NUM_BUFFERS-1:0] region_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_history_valid <= '0;
      pass_history_buffer <= '0;
      region_history_valid <= '0;
      region_history_buffer <= '0;
    end else begin
      pass_history_valid <= {pass_history_valid[ARRAY_PASS_LATENCY-2:0], pass_req.valid};
      pass_history_buffer <= {pass_history_buffer[ARRAY_PASS_LATENCY-2:0], decode_shape.buffer};
      region_history_valid <= {
        region_history_valid[ARRAY_READ_LATENCY-2:0], read_req.valid || write_req.valid
      };
      region_history_buffer <= {region_history_buffer[ARRAY_READ_LATENCY-2:0], decode_shape.buffer};
    end
  end

  always_comb begin
    pass_in_flight   = '0;
    region_in_flight = '0;
    for (int k = 0; k < NUM_BUFFERS; k++) begin
      for (int i = 0; i < ARRAY_PASS_LATENCY; i++) begin
        pass_in_flight[k] |= pass_history_valid[i] && pass_history_buffer[i] == 2'(k);
      end
      for (int i = 0; i < ARRAY_READ_LATENCY; i++) begin
        region_in_flight[k] |= region_history_valid[i] && region_history_buffer[i] == 2'(k);
      end
    end
  end

  a_pass_apart_from_regions :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_req.valid
      |-> !read_req.valid && !write_req.valid && !region_in_flight[decode_shape.buffer])
  else
    $error(
        "vx_soft_array: return pass of buffer %0d meets a region in flight", decode_shape.buffer
    );

  a_regions_apart_from_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req.valid || write_req.valid |-> !pass_in_flight[decode_shape.buffer])
  else
    $error(
        "vx_soft_array: region of buffer %0d meets a return pass in flight", decode_shape.buffer
    );

  // the pass maps its regions with the registered row bases of the shape
  a_shape_held_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) |pass_history_valid |-> $stable(
      decode_shape
  ))
  else $error("vx_soft_array: block shape changes while a return pass is in flight");

  a_return_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_req.valid |-> !pass_in_flight[return_req.buffer])
  else
    $error(
        "vx_soft_array: return beat of buffer %0d before its pass has landed", return_req.buffer
    );

  // port arguments
  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        load_req.valid,
        read_req.valid,
        write_req.valid,
        pass_req.valid,
        unload_req.valid,
        return_req.valid
      }
  ));

  a_load_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_req.valid |-> load_req.buffer < 2'(NUM_BUFFERS) && load_req.row_code != CODE_RESERVED
      && 32'(load_req.row_short) <= short_max(
      load_req.row_code
  ) && 2 * 32'(load_req.beat) < line_words(
      load_req.row_code, load_req.row_short
  ));

  a_unload_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_req.valid |-> unload_req.buffer < 2'(NUM_BUFFERS)
      && unload_req.row_code != CODE_RESERVED && 32'(unload_req.row_short) <= short_max(
      unload_req.row_code
  ) && 2 * 32'(unload_req.beat) < line_words(
      unload_req.row_code, unload_req.row_short
  ));

  a_return_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_req.valid |-> return_req.buffer < 2'(NUM_BUFFERS)
      && return_req.row_code != CODE_RESERVED && 32'(return_req.row_short) <= short_max(
      return_req.row_code
  ) && 2 * 32'(return_req.beat) < line_words(
      return_req.row_code, return_req.row_short
  ));

  a_pass_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_req.valid |-> !pass_req.region.column && !pass_req.region.depth
      && pass_req.ext_copies != 2'b10);

  a_decode_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_valid |-> decode_shape.buffer < 2'(NUM_BUFFERS)
      && decode_shape.row_code != CODE_RESERVED && decode_shape.col_code != CODE_RESERVED
      && 32'(decode_shape.row_short) <= short_max(
      decode_shape.row_code
  ) && 32'(decode_shape.col_short) <= short_max(
      decode_shape.col_code
  ));

  a_config :
  assert property (@(posedge clk) CFG.bank_addr_w == BANK_ADDR_W && CFG.num_engines == NUM_ENGINES);

  a_half_groups_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_q.valid || write_req_q.valid || pass_req_q.valid
      |-> row_half_group_q == row_half_group && column_half_group_q == column_half_group
      && row_words_q == row_words && column_words_q == column_words
      && plane_extra_q == plane_extra && row_base_q == row_base
      && block_base_q == block_base)
  else $error("vx_soft_array: region before the block shape reached the half-group registers");

  a_depth_offsets_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_q.valid && read_req_q.region.depth || write_req_q.valid && write_req_q.region.depth
      |-> depth_offset_q == depth_offset && pair_offset_q == pair_offset
      && half_offset_q == half_offset)
  else $error("vx_soft_array: depth region before the block shape reached the depth offsets");

  // the registered starts give the addresses of the whole map
  logic        [NUM_BANKS-1:0] read_reference_enable;
  bank_addrs_t                 read_reference_addr;
  logic        [          2:0] read_reference_rotation;
  logic        [NUM_BANKS-1:0] write_reference_enable;
  bank_addrs_t                 write_reference_addr;
  logic        [          2:0] write_reference_rotation;

  vx_array_region_map read_reference (
      .region(read_req_q.region),
      .lines(read_req_q.lines),
      .row_words(row_words_q),
      .plane_pairs(column_words_q[0]),
      .plane_extra(plane_extra_q),
      .row_base(row_base_q),
      .block_base(block_base_q),
      .row_half_group(row_half_group_q),
      .column_half_group(column_half_group_q),
      .depth_offset(depth_offset_q),
      .bank_enable(read_reference_enable),
      .bank_addr(read_reference_addr),
      .rotation(read_reference_rotation)
  );

  vx_array_region_map write_reference (
      .region(write_req_q.region),
      .lines(write_req_q.lines),
      .row_words(row_words_q),
      .plane_pairs(column_words_q[0]),
      .plane_extra(plane_extra_q),
      .row_base(row_base_q),
      .block_base(block_base_q),
      .row_half_group(row_half_group_q),
      .column_half_group(column_half_group_q),
      .depth_offset(depth_offset_q),
      .bank_enable(write_reference_enable),
      .bank_addr(write_reference_addr),
      .rotation(write_reference_rotation)
  );

  a_read_start_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req_q.valid |-> {read_enable, read_addr, read_rotation}
      == {read_reference_enable, read_reference_addr, read_reference_rotation})
  else $error("vx_soft_array: read region %p mapped off its registered start", read_req_q.region);

  a_write_start_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_req_q.valid |-> {write_enable, write_addr, write_rotation}
      == {write_reference_enable, write_reference_addr, write_reference_rotation})
  else $error("vx_soft_array: write region %p mapped off its registered start", write_req_q.region);

  // region maps
  vx_array_region_check read_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(read_req_q.valid),
      .region(read_req_q.region),
      .lines(read_req_q.lines),
      .buffer(decode_shape_q.buffer),
      .row_only(decode_shape_q.row_only),
      .row_code(decode_shape_q.row_code),
      .row_short(decode_shape_q.row_short),
      .col_code(decode_shape_q.col_code),
      .col_short(decode_shape_q.col_short),
      .depth_en(decode_shape_q.depth_en),
      .depth_code(decode_shape_q.depth_code),
      .depth_short(decode_shape_q.depth_short),
      .bank_enable(read_enable),
      .bank_addr(read_addr)
  );

  vx_array_region_check write_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(write_req_q.valid),
      .region(write_req_q.region),
      .lines(write_req_q.lines),
      .buffer(decode_shape_q.buffer),
      .row_only(decode_shape_q.row_only),
      .row_code(decode_shape_q.row_code),
      .row_short(decode_shape_q.row_short),
      .col_code(decode_shape_q.col_code),
      .col_short(decode_shape_q.col_short),
      .depth_en(decode_shape_q.depth_en),
      .depth_code(decode_shape_q.depth_code),
      .depth_short(decode_shape_q.depth_short),
      .bank_enable(write_enable),
      .bank_addr(write_addr)
  );

  // beat maps
  vx_array_beat_check load_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(load_req_q.valid),
      .row(load_req_q.row),
      .plane(load_req_q.plane),
      .beat(load_req_q.beat),
      .row_code(load_req_q.row_code),
      .row_short(load_req_q.row_short),
      .col_code(load_req_q.col_code),
      .col_short(load_req_q.col_short),
      .bank_enable(load_enable),
      .bank_addr(load_addr),
      .single_word(load_single)
  );

  vx_array_beat_check unload_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(unload_req_q.valid),
      .row(unload_req_q.row),
      .plane(unload_req_q.plane),
      .beat(unload_req_q.beat),
      .row_code(unload_req_q.row_code),
      .row_short(unload_req_q.row_short),
      .col_code(unload_req_q.col_code),
      .col_short(unload_req_q.col_short),
      .bank_enable(unload_enable),
      .bank_addr(unload_addr),
      .single_word(unload_single)
  );

  vx_array_beat_check return_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(return_req_q.valid),
      .row(return_req_q.row),
      .plane(return_req_q.plane),
      .beat(return_req_q.beat),
      .row_code(return_req_q.row_code),
      .row_short(return_req_q.row_short),
      .col_code(return_req_q.col_code),
      .col_short(return_req_q.col_short),
      .bank_enable(return_enable),
      .bank_addr(return_addr),
      .single_word(return_single)
  );
`endif

endmodule
