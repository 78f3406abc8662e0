module vx_soft_array #(
    parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           load_valid,
    input  logic                [                  1:0]                    load_buffer,
    input  vx_pkg::code_e                                                  load_row_code,
    input  vx_pkg::short_t                                                 load_row_short,
    input  vx_pkg::pos_t                                                   load_row,
    input  logic                [                  3:0]                    load_beat,
    input  logic                [                 15:0][              5:0] load_llr,
    input  logic                [                 15:0]                    load_hard,
    input  logic                [                  1:0]                    decode_buffer,
    input  vx_pkg::code_e                                                  decode_row_code,
    input  vx_pkg::short_t                                                 decode_row_short,
    input  vx_pkg::code_e                                                  decode_col_code,
    input  vx_pkg::short_t                                                 decode_col_short,
    input  logic                                                           read_valid,
    input  vx_pkg::region_t                                                read_region,
    input  logic                [                 15:0]                    read_lines,
    input  logic                                                           read_ext_enable,
    input  logic                                                           read_ext_copy,
    output vx_pkg::engine_in_t  [                 15:0]                    read_data,
    input  logic                                                           write_valid,
    input  vx_pkg::region_t                                                write_region,
    input  logic                [                 15:0]                    write_lines,
    input  logic                                                           write_ext_enable,
    input  logic                                                           write_ext_copy,
    input  vx_pkg::engine_out_t [                 15:0]                    write_data,
    input  logic                                                           pass_valid,
    input  vx_pkg::region_t                                                pass_region,
    input  logic                [                  1:0]                    pass_read_copy,
    input  logic                                                           unload_valid,
    input  logic                [                  1:0]                    unload_buffer,
    input  vx_pkg::code_e                                                  unload_row_code,
    input  vx_pkg::short_t                                                 unload_row_short,
    input  vx_pkg::pos_t                                                   unload_row,
    input  logic                [                  3:0]                    unload_beat,
    output logic                [                 15:0]                    unload_data,
    input  logic                                                           return_valid,
    input  logic                [                  1:0]                    return_buffer,
    input  vx_pkg::code_e                                                  return_row_code,
    input  vx_pkg::short_t                                                 return_row_short,
    input  vx_pkg::pos_t                                                   return_row,
    input  logic                [                  3:0]                    return_beat,
    output logic                [vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] return_data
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
  logic                    load_valid_q;
  logic        [ 1:0]      load_buffer_q;
  code_e                   load_row_code_q;
  short_t                  load_row_short_q;
  pos_t                    load_row_q;
  logic        [ 3:0]      load_beat_q;
  logic        [15:0][5:0] load_llr_q;
  logic        [15:0]      load_hard_q;
  logic        [ 1:0]      decode_buffer_q;
  code_e                   decode_row_code_q;
  short_t                  decode_row_short_q;
  code_e                   decode_col_code_q;
  short_t                  decode_col_short_q;
  logic                    read_valid_q;
  region_t                 read_region_q;
  logic        [15:0]      read_lines_q;
  logic                    read_ext_enable_q;
  logic                    read_ext_copy_q;
  logic                    write_valid_q;
  region_t                 write_region_q;
  logic        [15:0]      write_lines_q;
  logic                    write_ext_enable_q;
  logic                    write_ext_copy_q;
  engine_out_t [15:0]      write_data_q;
  logic                    pass_valid_q;
  region_t                 pass_region_q;
  logic        [ 1:0]      pass_read_copy_q;
  logic                    unload_valid_q;
  logic        [ 1:0]      unload_buffer_q;
  code_e                   unload_row_code_q;
  short_t                  unload_row_short_q;
  pos_t                    unload_row_q;
  logic        [ 3:0]      unload_beat_q;
  logic                    return_valid_q;
  logic        [ 1:0]      return_buffer_q;
  code_e                   return_row_code_q;
  short_t                  return_row_short_q;
  pos_t                    return_row_q;
  logic        [ 3:0]      return_beat_q;

  vx_array_port_regs port_regs (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_buffer(load_buffer),
      .load_row_code(load_row_code),
      .load_row_short(load_row_short),
      .load_row(load_row),
      .load_beat(load_beat),
      .load_llr(load_llr),
      .load_hard(load_hard),
      .decode_buffer(decode_buffer),
      .decode_row_code(decode_row_code),
      .decode_row_short(decode_row_short),
      .decode_col_code(decode_col_code),
      .decode_col_short(decode_col_short),
      .read_valid(read_valid),
      .read_region(read_region),
      .read_lines(read_lines),
      .read_ext_enable(read_ext_enable),
      .read_ext_copy(read_ext_copy),
      .write_valid(write_valid),
      .write_region(write_region),
      .write_lines(write_lines),
      .write_ext_enable(write_ext_enable),
      .write_ext_copy(write_ext_copy),
      .write_data(write_data),
      .pass_valid(pass_valid),
      .pass_region(pass_region),
      .pass_read_copy(pass_read_copy),
      .unload_valid(unload_valid),
      .unload_buffer(unload_buffer),
      .unload_row_code(unload_row_code),
      .unload_row_short(unload_row_short),
      .unload_row(unload_row),
      .unload_beat(unload_beat),
      .return_valid(return_valid),
      .return_buffer(return_buffer),
      .return_row_code(return_row_code),
      .return_row_short(return_row_short),
      .return_row(return_row),
      .return_beat(return_beat),
      .load_valid_q(load_valid_q),
      .load_buffer_q(load_buffer_q),
      .load_row_code_q(load_row_code_q),
      .load_row_short_q(load_row_short_q),
      .load_row_q(load_row_q),
      .load_beat_q(load_beat_q),
      .load_llr_q(load_llr_q),
      .load_hard_q(load_hard_q),
      .decode_buffer_q(decode_buffer_q),
      .decode_row_code_q(decode_row_code_q),
      .decode_row_short_q(decode_row_short_q),
      .decode_col_code_q(decode_col_code_q),
      .decode_col_short_q(decode_col_short_q),
      .read_valid_q(read_valid_q),
      .read_region_q(read_region_q),
      .read_lines_q(read_lines_q),
      .read_ext_enable_q(read_ext_enable_q),
      .read_ext_copy_q(read_ext_copy_q),
      .write_valid_q(write_valid_q),
      .write_region_q(write_region_q),
      .write_lines_q(write_lines_q),
      .write_ext_enable_q(write_ext_enable_q),
      .write_ext_copy_q(write_ext_copy_q),
      .write_data_q(write_data_q),
      .pass_valid_q(pass_valid_q),
      .pass_region_q(pass_region_q),
      .pass_read_copy_q(pass_read_copy_q),
      .unload_valid_q(unload_valid_q),
      .unload_buffer_q(unload_buffer_q),
      .unload_row_code_q(unload_row_code_q),
      .unload_row_short_q(unload_row_short_q),
      .unload_row_q(unload_row_q),
      .unload_beat_q(unload_beat_q),
      .return_valid_q(return_valid_q),
      .return_buffer_q(return_buffer_q),
      .return_row_code_q(return_row_code_q),
      .return_row_short_q(return_row_short_q),
      .return_row_q(return_row_q),
      .return_beat_q(return_beat_q)
  );

  // Half-empty groups of the decode port, from the block shape. The extra
  // register keeps the shape decode off the request path. It is safe because
  // the shape holds from block_start to the end of the block, and the first
  // region reaches the port registers at least two cycles after the shape.
  logic [4:0] row_half_group;
  logic [4:0] column_half_group;
  logic [4:0] row_half_group_q;
  logic [4:0] column_half_group_q;

  vx_array_half_group row_half (
      .code(decode_col_code_q),
      .shortening(decode_col_short_q),
      .group(row_half_group)
  );

  vx_array_half_group column_half (
      .code(decode_row_code_q),
      .shortening(decode_row_short_q),
      .group(column_half_group)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_half_group_q    <= '1;
      column_half_group_q <= '1;
    end else begin
      row_half_group_q    <= row_half_group;
      column_half_group_q <= column_half_group;
    end
  end

  // port addressing
  bank_mask_t  load_enable;
  bank_mask_t  load_odd;
  bank_addrs_t load_addr;
  logic        load_single;
  bank_mask_t  unload_enable;
  bank_addrs_t unload_addr;
  logic        unload_single;
  bank_mask_t  return_enable;
  bank_addrs_t return_addr;
  logic        return_single;
  bank_mask_t  read_region_enable;
  bank_mask_t  read_enable;
  bank_addrs_t read_addr;
  bank_mask_t  write_region_enable;
  bank_mask_t  write_enable;
  bank_addrs_t write_addr;

  vx_array_beat_map load_map (
      .valid(load_valid_q),
      .row(load_row_q),
      .beat(load_beat_q),
      .row_code(load_row_code_q),
      .row_short(load_row_short_q),
      .bank_enable(load_enable),
      .bank_addr(load_addr),
      .single_word(load_single)
  );

  vx_array_beat_map unload_map (
      .valid(unload_valid_q),
      .row(unload_row_q),
      .beat(unload_beat_q),
      .row_code(unload_row_code_q),
      .row_short(unload_row_short_q),
      .bank_enable(unload_enable),
      .bank_addr(unload_addr),
      .single_word(unload_single)
  );

  vx_array_beat_map return_map (
      .valid(return_valid_q),
      .row(return_row_q),
      .beat(return_beat_q),
      .row_code(return_row_code_q),
      .row_short(return_row_short_q),
      .bank_enable(return_enable),
      .bank_addr(return_addr),
      .single_word(return_single)
  );

  vx_array_region_map read_map (
      .region(read_region_q),
      .row_code(decode_row_code_q),
      .row_short(decode_row_short_q),
      .row_half_group(row_half_group_q),
      .column_half_group(column_half_group_q),
      .bank_enable(read_region_enable),
      .bank_addr(read_addr)
  );

  vx_array_region_map write_map (
      .region(write_region_q),
      .row_code(decode_row_code_q),
      .row_short(decode_row_short_q),
      .row_half_group(row_half_group_q),
      .column_half_group(column_half_group_q),
      .bank_enable(write_region_enable),
      .bank_addr(write_addr)
  );

  // Only the banks of the engines with a line are requested. Engine e of a
  // row region holds word s of row 16g+e, which lies in bank e on even steps
  // and in bank e+8 mod 16 on odd steps. A column region has all its lines.
  function automatic bank_mask_t line_banks(logic [15:0] lines, logic column, logic odd_step);
    if (column) begin
      return '1;
    end
    return odd_step ? {lines[HALF-1:0], lines[NUM_BANKS-1:HALF]} : lines;
  endfunction

  assign read_enable = read_region_enable & line_banks(
      read_lines_q, read_region_q.column, read_region_q.step[0]
  );
  assign write_enable = write_region_enable & line_banks(
      write_lines_q, write_region_q.column, write_region_q.step[0]
  );

  // write words
  soft_words_t  load_llr_words;
  bit_words_t   load_hard_words;
  engine_soft_t write_ext_lanes;
  engine_bits_t write_decision_lanes;
  soft_words_t  write_ext_words;
  bit_words_t   write_decision_words;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_load_word
    assign load_odd[b] = (b >= HALF) ^ load_row_q[3];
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
      .column(write_region_q.column),
      .swap(write_region_q.step[0]),
      .engine_word(write_ext_lanes),
      .bank_word(write_ext_words)
  );

  vx_array_scatter #(
      .LANE_W(1)
  ) decision_scatter (
      .column(write_region_q.column),
      .swap(write_region_q.step[0]),
      .engine_word(write_decision_lanes),
      .bank_word(write_decision_words)
  );

  // stores
  soft_rsp_t [NUM_BUFFERS-1:0] llr_response;
  bit_rsp_t [NUM_BUFFERS-1:0] decision_response;
  soft_rsp_t [NUM_EXT_COPIES-1:0] ext_response;

  // return pass
  logic [NUM_EXT_COPIES-1:0] pass_read_hit;
  bank_mask_t pass_read_enable;
  bank_addrs_t pass_read_addr;
  logic pass_write_valid;
  logic [1:0] pass_write_buffer;
  bank_mask_t pass_write_enable;
  bank_addrs_t pass_write_addr;
  soft_words_t pass_write_words;

  vx_array_return_pass return_pass (
      .clk(clk),
      .rst_n(rst_n),
      .valid(pass_valid_q),
      .region(pass_region_q),
      .read_copy(pass_read_copy_q),
      .buffer(decode_buffer_q),
      .row_code(decode_row_code_q),
      .row_short(decode_row_short_q),
      .row_half_group(row_half_group_q),
      .col_code(decode_col_code_q),
      .col_short(decode_col_short_q),
      .ext_response(ext_response),
      .read_hit(pass_read_hit),
      .read_enable(pass_read_enable),
      .read_addr(pass_read_addr),
      .write_valid(pass_write_valid),
      .write_buffer(pass_write_buffer),
      .write_enable(pass_write_enable),
      .write_addr(pass_write_addr),
      .write_words(pass_write_words)
  );

  vx_array_stores #(
      .DEPTH(DEPTH)
  ) stores (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid_q),
      .load_buffer(load_buffer_q),
      .load_enable(load_enable),
      .load_addr(load_addr),
      .load_llr_words(load_llr_words),
      .load_hard_words(load_hard_words),
      .decode_buffer(decode_buffer_q),
      .read_valid(read_valid_q),
      .read_ext_enable(read_ext_enable_q),
      .read_ext_copy(read_ext_copy_q),
      .read_enable(read_enable),
      .read_addr(read_addr),
      .write_valid(write_valid_q),
      .write_ext_enable(write_ext_enable_q),
      .write_ext_copy(write_ext_copy_q),
      .write_enable(write_enable),
      .write_addr(write_addr),
      .write_ext_words(write_ext_words),
      .write_decision_words(write_decision_words),
      .pass_read_hit(pass_read_hit),
      .pass_read_enable(pass_read_enable),
      .pass_read_addr(pass_read_addr),
      .pass_write_valid(pass_write_valid),
      .pass_write_buffer(pass_write_buffer),
      .pass_write_enable(pass_write_enable),
      .pass_write_addr(pass_write_addr),
      .pass_write_words(pass_write_words),
      .unload_valid(unload_valid_q),
      .unload_buffer(unload_buffer_q),
      .unload_enable(unload_enable),
      .unload_addr(unload_addr),
      .return_valid(return_valid_q),
      .return_buffer(return_buffer_q),
      .return_enable(return_enable),
      .return_addr(return_addr),
      .llr_response(llr_response),
      .decision_response(decision_response),
      .ext_response(ext_response)
  );

  // read data to the engines and the output unit
  vx_array_lane_select lane_select (
      .clk(clk),
      .rst_n(rst_n),
      .read_valid(read_valid_q),
      .read_column(read_region_q.column),
      .read_swap(read_region_q.step[0]),
      .read_ext_enable(read_ext_enable_q),
      .read_ext_copy(read_ext_copy_q),
      .decode_buffer(decode_buffer_q),
      .unload_valid(unload_valid_q),
      .unload_buffer(unload_buffer_q),
      .unload_bank(unload_row_q[3:0]),
      .unload_single(unload_single),
      .return_valid(return_valid_q),
      .return_buffer(return_buffer_q),
      .return_bank(return_row_q[3:0]),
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

  assign decode_valid = read_valid || write_valid || pass_valid;

  a_load_decode_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && decode_valid |-> load_buffer != decode_buffer);

  a_load_unload_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && unload_valid |-> load_buffer != unload_buffer);

  a_load_return_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && return_valid |-> load_buffer != return_buffer);

  a_decode_unload_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_valid && unload_valid |-> decode_buffer != unload_buffer);

  a_decode_return_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_valid && return_valid |-> decode_buffer != return_buffer);

  // the output unit and the return unit both work on the buffer in the UNLOAD role
  a_unload_return_same_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_valid && return_valid |-> unload_buffer == return_buffer);

  a_ext_copies_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_ext_enable && write_valid && write_ext_enable
      |-> read_ext_copy != write_ext_copy);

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
      pass_history_valid <= {pass_history_valid[ARRAY_PASS_LATENCY-2:0], pass_valid};
      pass_history_buffer <= {pass_history_buffer[ARRAY_PASS_LATENCY-2:0], decode_buffer};
      region_history_valid <= {
        region_history_valid[ARRAY_READ_LATENCY-2:0], read_valid || write_valid
      };
      region_history_buffer <= {region_history_buffer[ARRAY_READ_LATENCY-2:0], decode_buffer};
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
      pass_valid |-> !read_valid && !write_valid && !region_in_flight[decode_buffer])
  else $error("vx_soft_array: return pass of buffer %0d meets a region in flight", decode_buffer);

  a_regions_apart_from_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid || write_valid |-> !pass_in_flight[decode_buffer])
  else $error("vx_soft_array: region of buffer %0d meets a return pass in flight", decode_buffer);

  a_return_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid |-> !pass_in_flight[return_buffer])
  else $error("vx_soft_array: return beat of buffer %0d before its pass has landed", return_buffer);

  // port arguments
  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {load_valid, read_valid, write_valid, pass_valid, unload_valid, return_valid}
  ));

  a_load_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> load_buffer < 2'(NUM_BUFFERS) && load_row_code != CODE_RESERVED
      && 32'(load_row_short) <= short_max(
      load_row_code
  ) && 2 * 32'(load_beat) < line_words(
      load_row_code, load_row_short
  ));

  a_unload_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_valid |-> unload_buffer < 2'(NUM_BUFFERS) && unload_row_code != CODE_RESERVED
      && 32'(unload_row_short) <= short_max(
      unload_row_code
  ) && 2 * 32'(unload_beat) < line_words(
      unload_row_code, unload_row_short
  ));

  a_return_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid |-> return_buffer < 2'(NUM_BUFFERS) && return_row_code != CODE_RESERVED
      && 32'(return_row_short) <= short_max(
      return_row_code
  ) && 2 * 32'(return_beat) < line_words(
      return_row_code, return_row_short
  ));

  a_pass_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid |-> !pass_region.column && pass_read_copy != 2'b10);

  a_decode_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_valid |-> decode_buffer < 2'(NUM_BUFFERS)
      && decode_row_code != CODE_RESERVED && decode_col_code != CODE_RESERVED
      && 32'(decode_row_short) <= short_max(
      decode_row_code
  ) && 32'(decode_col_short) <= short_max(
      decode_col_code
  ));

  a_config :
  assert property (@(posedge clk) CFG.bank_addr_w == BANK_ADDR_W && CFG.num_engines == NUM_ENGINES);

  a_half_groups_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q || write_valid_q || pass_valid_q |-> row_half_group_q == row_half_group
      && column_half_group_q == column_half_group)
  else $error("vx_soft_array: region before the block shape reached the half-group registers");

  // region maps
  vx_array_region_check read_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(read_valid_q),
      .region(read_region_q),
      .lines(read_lines_q),
      .buffer(decode_buffer_q),
      .row_code(decode_row_code_q),
      .row_short(decode_row_short_q),
      .col_code(decode_col_code_q),
      .col_short(decode_col_short_q),
      .bank_enable(read_enable),
      .bank_addr(read_addr)
  );

  vx_array_region_check write_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(write_valid_q),
      .region(write_region_q),
      .lines(write_lines_q),
      .buffer(decode_buffer_q),
      .row_code(decode_row_code_q),
      .row_short(decode_row_short_q),
      .col_code(decode_col_code_q),
      .col_short(decode_col_short_q),
      .bank_enable(write_enable),
      .bank_addr(write_addr)
  );

  // beat maps
  vx_array_beat_check load_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(load_valid_q),
      .row(load_row_q),
      .beat(load_beat_q),
      .row_code(load_row_code_q),
      .row_short(load_row_short_q),
      .bank_enable(load_enable),
      .bank_addr(load_addr),
      .single_word(load_single)
  );

  vx_array_beat_check unload_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(unload_valid_q),
      .row(unload_row_q),
      .beat(unload_beat_q),
      .row_code(unload_row_code_q),
      .row_short(unload_row_short_q),
      .bank_enable(unload_enable),
      .bank_addr(unload_addr),
      .single_word(unload_single)
  );

  vx_array_beat_check return_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(return_valid_q),
      .row(return_row_q),
      .beat(return_beat_q),
      .row_code(return_row_code_q),
      .row_short(return_row_short_q),
      .bank_enable(return_enable),
      .bank_addr(return_addr),
      .single_word(return_single)
  );
`endif

endmodule
