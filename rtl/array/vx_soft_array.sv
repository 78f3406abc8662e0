module vx_soft_array #(
    parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            load_valid,
    input  logic                [ 1:0]      load_buffer,
    input  vx_pkg::code_e                   load_row_code,
    input  vx_pkg::short_t                  load_row_short,
    input  vx_pkg::pos_t                    load_row,
    input  logic                [ 3:0]      load_beat,
    input  logic                [15:0][5:0] load_llr,
    input  logic                [15:0]      load_hard,
    input  logic                [ 1:0]      decode_buffer,
    input  vx_pkg::code_e                   decode_row_code,
    input  vx_pkg::short_t                  decode_row_short,
    input  vx_pkg::code_e                   decode_col_code,
    input  vx_pkg::short_t                  decode_col_short,
    input  logic                            read_valid,
    input  vx_pkg::region_t                 read_region,
    input  logic                            read_ext_enable,
    input  logic                            read_ext_copy,
    output vx_pkg::engine_in_t  [15:0]      read_data,
    input  logic                            write_valid,
    input  vx_pkg::region_t                 write_region,
    input  logic                            write_ext_enable,
    input  logic                            write_ext_copy,
    input  vx_pkg::engine_out_t [15:0]      write_data,
    input  logic                            unload_valid,
    input  logic                [ 1:0]      unload_buffer,
    input  vx_pkg::code_e                   unload_row_code,
    input  vx_pkg::short_t                  unload_row_short,
    input  vx_pkg::pos_t                    unload_row,
    input  logic                [ 3:0]      unload_beat,
    output logic                [15:0]      unload_data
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

  // Every input is registered at the port, without an enable, so that a port
  // drives only the D pin of its own register and the sending unit keeps its
  // whole budget. All requests are delayed by the same cycle and keep their
  // order.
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
  logic                    read_ext_enable_q;
  logic                    read_ext_copy_q;
  logic                    write_valid_q;
  region_t                 write_region_q;
  logic                    write_ext_enable_q;
  logic                    write_ext_copy_q;
  engine_out_t [15:0]      write_data_q;
  logic                    unload_valid_q;
  logic        [ 1:0]      unload_buffer_q;
  code_e                   unload_row_code_q;
  short_t                  unload_row_short_q;
  pos_t                    unload_row_q;
  logic        [ 3:0]      unload_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q       <= 1'b0;
      load_buffer_q      <= '0;
      load_row_code_q    <= CODE_N64;
      load_row_short_q   <= '0;
      load_row_q         <= '0;
      load_beat_q        <= '0;
      decode_buffer_q    <= '0;
      decode_row_code_q  <= CODE_N64;
      decode_row_short_q <= '0;
      decode_col_code_q  <= CODE_N64;
      decode_col_short_q <= '0;
      read_valid_q       <= 1'b0;
      read_region_q      <= '0;
      read_ext_enable_q  <= 1'b0;
      read_ext_copy_q    <= 1'b0;
      write_valid_q      <= 1'b0;
      write_region_q     <= '0;
      write_ext_enable_q <= 1'b0;
      write_ext_copy_q   <= 1'b0;
      unload_valid_q     <= 1'b0;
      unload_buffer_q    <= '0;
      unload_row_code_q  <= CODE_N64;
      unload_row_short_q <= '0;
      unload_row_q       <= '0;
      unload_beat_q      <= '0;
    end else begin
      load_valid_q       <= load_valid;
      load_buffer_q      <= load_buffer;
      load_row_code_q    <= load_row_code;
      load_row_short_q   <= load_row_short;
      load_row_q         <= load_row;
      load_beat_q        <= load_beat;
      decode_buffer_q    <= decode_buffer;
      decode_row_code_q  <= decode_row_code;
      decode_row_short_q <= decode_row_short;
      decode_col_code_q  <= decode_col_code;
      decode_col_short_q <= decode_col_short;
      read_valid_q       <= read_valid;
      read_region_q      <= read_region;
      read_ext_enable_q  <= read_ext_enable;
      read_ext_copy_q    <= read_ext_copy;
      write_valid_q      <= write_valid;
      write_region_q     <= write_region;
      write_ext_enable_q <= write_ext_enable;
      write_ext_copy_q   <= write_ext_copy;
      unload_valid_q     <= unload_valid;
      unload_buffer_q    <= unload_buffer;
      unload_row_code_q  <= unload_row_code;
      unload_row_short_q <= unload_row_short;
      unload_row_q       <= unload_row;
      unload_beat_q      <= unload_beat;
    end
  end

  always_ff @(posedge clk) begin
    load_llr_q   <= load_llr;
    load_hard_q  <= load_hard;
    write_data_q <= write_data;
  end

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
  bank_mask_t  read_enable;
  bank_addrs_t read_addr;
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

  vx_array_region_map read_map (
      .region(read_region_q),
      .row_code(decode_row_code_q),
      .row_short(decode_row_short_q),
      .row_half_group(row_half_group_q),
      .column_half_group(column_half_group_q),
      .bank_enable(read_enable),
      .bank_addr(read_addr)
  );

  vx_array_region_map write_map (
      .region(write_region_q),
      .row_code(decode_row_code_q),
      .row_short(decode_row_short_q),
      .row_half_group(row_half_group_q),
      .column_half_group(column_half_group_q),
      .bank_enable(write_enable),
      .bank_addr(write_addr)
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

  // port to buffer routing
  logic [NUM_BUFFERS-1:0] load_hit;
  logic [NUM_BUFFERS-1:0] read_hit;
  logic [NUM_BUFFERS-1:0] write_hit;
  logic [NUM_BUFFERS-1:0] unload_hit;
  logic [NUM_EXT_COPIES-1:0] ext_read_hit;
  logic [NUM_EXT_COPIES-1:0] ext_write_hit;

  for (genvar k = 0; k < NUM_BUFFERS; k++) begin : g_buffer_hit
    assign load_hit[k]   = load_valid_q && (load_buffer_q == 2'(k));
    assign read_hit[k]   = read_valid_q && (decode_buffer_q == 2'(k));
    assign write_hit[k]  = write_valid_q && (decode_buffer_q == 2'(k));
    assign unload_hit[k] = unload_valid_q && (unload_buffer_q == 2'(k));
  end

  for (genvar c = 0; c < NUM_EXT_COPIES; c++) begin : g_copy_hit
    assign ext_read_hit[c]  = read_valid_q && read_ext_enable_q && (read_ext_copy_q == 1'(c));
    assign ext_write_hit[c] = write_valid_q && write_ext_enable_q && (write_ext_copy_q == 1'(c));
  end

  // stores
  soft_req_t [NUM_BUFFERS-1:0] llr_request;
  soft_rsp_t [NUM_BUFFERS-1:0] llr_response;
  bit_req_t [NUM_BUFFERS-1:0] decision_request;
  bit_rsp_t [NUM_BUFFERS-1:0] decision_response;
  soft_req_t [NUM_EXT_COPIES-1:0] ext_request;
  soft_rsp_t [NUM_EXT_COPIES-1:0] ext_response;

  for (genvar k = 0; k < NUM_BUFFERS; k++) begin : g_buffer
    always_comb begin
      llr_request[k].enable = (load_hit[k] ? load_enable : '0) | (read_hit[k] ? read_enable : '0);
      llr_request[k].write  = load_hit[k];
      llr_request[k].addr   = load_hit[k] ? load_addr : read_addr;
      llr_request[k].wdata  = load_llr_words;
    end

    always_comb begin
      decision_request[k].enable = (load_hit[k] ? load_enable : '0) |
          (write_hit[k] ? write_enable : '0) | (unload_hit[k] ? unload_enable : '0);
      decision_request[k].write = load_hit[k] || write_hit[k];
      if (load_hit[k]) begin
        decision_request[k].addr = load_addr;
      end else if (write_hit[k]) begin
        decision_request[k].addr = write_addr;
      end else begin
        decision_request[k].addr = unload_addr;
      end
      decision_request[k].wdata = load_hit[k] ? load_hard_words : write_decision_words;
    end

    vx_array_bank_group #(
        .req_t(soft_req_t),
        .rsp_t(soft_rsp_t),
        .DEPTH(DEPTH)
    ) llr_store (
        .clk(clk),
        .rst_n(rst_n),
        .request(llr_request[k]),
        .response(llr_response[k])
    );

    vx_array_bank_group #(
        .req_t(bit_req_t),
        .rsp_t(bit_rsp_t),
        .DEPTH(DEPTH)
    ) decision_store (
        .clk(clk),
        .rst_n(rst_n),
        .request(decision_request[k]),
        .response(decision_response[k])
    );
  end

  for (genvar c = 0; c < NUM_EXT_COPIES; c++) begin : g_copy
    always_comb begin
      ext_request[c].enable = (ext_read_hit[c] ? read_enable : '0) |
          (ext_write_hit[c] ? write_enable : '0);
      ext_request[c].write = ext_write_hit[c];
      ext_request[c].addr = ext_write_hit[c] ? write_addr : read_addr;
      ext_request[c].wdata = write_ext_words;
    end

    vx_array_bank_group #(
        .req_t(soft_req_t),
        .rsp_t(soft_rsp_t),
        .DEPTH(DEPTH)
    ) ext_store (
        .clk(clk),
        .rst_n(rst_n),
        .request(ext_request[c]),
        .response(ext_response[c])
    );
  end

  // read return selects, one stage per bank register and RAM
  typedef struct packed {
    logic       column;
    logic       swap;
    logic       ext_enable;
    logic       ext_copy;
    logic [1:0] buffer;
  } read_select_t;

  typedef struct packed {
    logic [1:0] buffer;
    logic [3:0] bank;
    logic       single;
  } unload_select_t;

  read_select_t   read_select;
  read_select_t   read_access_select;
  read_select_t   read_return_select;
  unload_select_t unload_select;
  unload_select_t unload_access_select;
  unload_select_t unload_return_select;
  logic           read_access_valid;
  logic           read_return_valid;
  logic           unload_access_valid;
  logic           unload_return_valid;

  assign read_select = '{
          column: read_region_q.column,
          swap: read_region_q.step[0],
          ext_enable: read_ext_enable_q,
          ext_copy: read_ext_copy_q,
          buffer: decode_buffer_q
      };
  assign unload_select = '{
          buffer: unload_buffer_q,
          bank: unload_row_q[3:0],
          single: unload_single
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_access_valid <= 1'b0;
      read_return_valid <= 1'b0;
      unload_access_valid <= 1'b0;
      unload_return_valid <= 1'b0;
      read_access_select <= '0;
      read_return_select <= '0;
      unload_access_select <= '0;
      unload_return_select <= '0;
    end else begin
      read_access_valid   <= read_valid_q;
      read_return_valid   <= read_access_valid;
      unload_access_valid <= unload_valid_q;
      unload_return_valid <= unload_access_valid;
      if (read_valid_q) begin
        read_access_select <= read_select;
      end
      if (read_access_valid) begin
        read_return_select <= read_access_select;
      end
      if (unload_valid_q) begin
        unload_access_select <= unload_select;
      end
      if (unload_access_valid) begin
        unload_return_select <= unload_access_select;
      end
    end
  end

  soft_words_t  read_llr_words;
  soft_words_t  read_ext_words;
  bit_words_t   unload_words;
  engine_soft_t read_llr_lanes;
  engine_soft_t read_ext_lanes;

  always_comb begin
    read_llr_words = '0;
    unload_words   = '0;
    for (int k = 0; k < NUM_BUFFERS; k++) begin
      if (read_return_select.buffer == 2'(k)) begin
        read_llr_words = llr_response[k].rdata;
      end
      if (unload_return_select.buffer == 2'(k)) begin
        unload_words = decision_response[k].rdata;
      end
    end
  end

  // half-iteration 0 has no extrinsic, so the read returns zero
  assign read_ext_words = read_return_select.ext_enable ?
      ext_response[read_return_select.ext_copy].rdata : '0;

  vx_array_gather #(
      .LANE_W(LLR_W)
  ) llr_gather (
      .column(read_return_select.column),
      .swap(read_return_select.swap),
      .bank_word(read_llr_words),
      .engine_word(read_llr_lanes)
  );

  vx_array_gather #(
      .LANE_W(LLR_W)
  ) ext_gather (
      .column(read_return_select.column),
      .swap(read_return_select.swap),
      .bank_word(read_ext_words),
      .engine_word(read_ext_lanes)
  );

  // output registers
  engine_in_t [NUM_ENGINES-1:0] read_output;

  always_ff @(posedge clk) begin
    if (read_return_valid) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        read_output[e].llr <= read_llr_lanes[e];
        read_output[e].ext <= read_ext_lanes[e];
      end
    end
    if (unload_return_valid) begin
      // the second word of a single-word beat was not read, so it is sent as zero
      unload_data <= {
        unload_return_select.single ? '0 : unload_words[unload_return_select.bank^4'(HALF)],
        unload_words[unload_return_select.bank]
      };
    end
  end

  // One more stage toward the engines, so that layout can place a register
  // on the way to each of them. It has no enable, to keep a select net from
  // spanning the engines, and repeats the stage before it one cycle later.
  always_ff @(posedge clk) begin
    read_data <= read_output;
  end

  // the scheduler and the output unit time their beats by these
  if (ARRAY_READ_LATENCY != 5 || ARRAY_UNLOAD_LATENCY != 4) begin : g_latency_check
    $error("vx_soft_array: read latencies differ from ARRAY_READ_LATENCY and ARRAY_UNLOAD_LATENCY");
  end

`ifndef SYNTHESIS
  // port contention
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] llr_read_banks;
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] llr_write_banks;
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] decision_read_banks;
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] decision_load_banks;
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] decision_write_banks;
  logic [NUM_EXT_COPIES-1:0][NUM_BANKS-1:0] ext_read_banks;
  logic [NUM_EXT_COPIES-1:0][NUM_BANKS-1:0] ext_write_banks;
  logic bank_conflict;

  always_comb begin
    bank_conflict = 1'b0;
    for (int k = 0; k < NUM_BUFFERS; k++) begin
      llr_read_banks[k] = {NUM_BANKS{read_hit[k]}};
      llr_write_banks[k] = load_hit[k] ? load_enable : '0;
      decision_read_banks[k] = unload_hit[k] ? unload_enable : '0;
      decision_load_banks[k] = load_hit[k] ? load_enable : '0;
      decision_write_banks[k] = {NUM_BANKS{write_hit[k]}};
      bank_conflict |= |(llr_read_banks[k] & llr_write_banks[k]);
      bank_conflict |= |(decision_read_banks[k] & (decision_load_banks[k] | decision_write_banks[k]));
      bank_conflict |= |(decision_load_banks[k] & decision_write_banks[k]);
    end
    for (int c = 0; c < NUM_EXT_COPIES; c++) begin
      ext_read_banks[c]  = {NUM_BANKS{ext_read_hit[c]}};
      ext_write_banks[c] = {NUM_BANKS{ext_write_hit[c]}};
      bank_conflict |= |(ext_read_banks[c] & ext_write_banks[c]);
    end
  end

  a_no_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_conflict);

  a_load_decode_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && (read_valid || write_valid) |-> load_buffer != decode_buffer);

  a_load_unload_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && unload_valid |-> load_buffer != unload_buffer);

  a_decode_unload_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_valid || write_valid) && unload_valid |-> decode_buffer != unload_buffer);

  a_ext_copies_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_ext_enable && write_valid && write_ext_enable
      |-> read_ext_copy != write_ext_copy);

  // port arguments
  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {load_valid, read_valid, write_valid, unload_valid}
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

  a_decode_args :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid || write_valid |-> decode_buffer < 2'(NUM_BUFFERS)
      && decode_row_code != CODE_RESERVED && decode_col_code != CODE_RESERVED
      && 32'(decode_row_short) <= short_max(
      decode_row_code
  ) && 32'(decode_col_short) <= short_max(
      decode_col_code
  ));

  a_config :
  assert property (@(posedge clk) CFG.bank_addr_w == BANK_ADDR_W && CFG.num_engines == NUM_ENGINES);

  // bank enables of every store against the banks that the ports address
  // a load or unload beat is words 2b and 2b+1 of its row, or 2b alone at the end of the row
  bank_mask_t load_banks;
  bank_mask_t unload_banks;

  always_comb begin
    load_banks   = '0;
    unload_banks = '0;
    if (load_valid_q) begin
      load_banks[word_bank(32'(load_row_q), 2*32'(load_beat_q))] = 1'b1;
      if (2 * 32'(load_beat_q) + 1 < line_words(load_row_code_q, load_row_short_q)) begin
        load_banks[word_bank(32'(load_row_q), 2*32'(load_beat_q)+1)] = 1'b1;
      end
    end
    if (unload_valid_q) begin
      unload_banks[word_bank(32'(unload_row_q), 2*32'(unload_beat_q))] = 1'b1;
      if (2 * 32'(unload_beat_q) + 1 < line_words(unload_row_code_q, unload_row_short_q)) begin
        unload_banks[word_bank(32'(unload_row_q), 2*32'(unload_beat_q)+1)] = 1'b1;
      end
    end
  end

  // Every requested bank of a beat must reach a word of the beat's own row
  // inside the row. The word is found back from the bank and the address.
  function automatic logic beat_word_inside(int unsigned bank, bank_addr_t addr, pos_t row,
                                            int unsigned beat, code_e code, short_t shortening);
    int unsigned words;
    int unsigned word;
    int unsigned reached_row;
    words = line_words(code, shortening);
    word = 32'(addr) % words;
    reached_row = NUM_BANKS * (32'(addr) / words) + (bank + NUM_BANKS - 8 * (word % 2)) % NUM_BANKS;
    return reached_row == 32'(row) && word / 2 == beat && word < words;
  endfunction

  logic load_outside;
  logic unload_outside;

  always_comb begin
    load_outside   = 1'b0;
    unload_outside = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (load_enable[b] && !beat_word_inside(
              b, load_addr[b], load_row_q, 32'(load_beat_q), load_row_code_q, load_row_short_q
          )) begin
        load_outside = 1'b1;
      end
      if (unload_enable[b] && !beat_word_inside(
              b,
              unload_addr[b],
              unload_row_q,
              32'(unload_beat_q),
              unload_row_code_q,
              unload_row_short_q
          )) begin
        unload_outside = 1'b1;
      end
    end
  end

  logic load_single_expected;
  logic unload_single_expected;

  assign load_single_expected = 2 * 32'(load_beat_q) + 1 == line_words(
      load_row_code_q, load_row_short_q
  );
  assign unload_single_expected = 2 * 32'(unload_beat_q) + 1 == line_words(
      unload_row_code_q, unload_row_short_q
  );

  a_load_single_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid_q |-> load_single == load_single_expected);

  a_unload_single_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_valid_q |-> unload_single == unload_single_expected);

  a_load_inside_row :
  assert property (@(posedge clk) disable iff (!rst_n) !load_outside)
  else $error("vx_soft_array: load beat outside its row");

  a_unload_inside_row :
  assert property (@(posedge clk) disable iff (!rst_n) !unload_outside)
  else $error("vx_soft_array: unload beat outside its row");

  a_half_groups_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q || write_valid_q |-> row_half_group_q == row_half_group
      && column_half_group_q == column_half_group)
  else $error("vx_soft_array: region before the block shape reached the half-group registers");

  // a region holds one word of every bank of the rows or columns that exist
  for (genvar k = 0; k < NUM_BUFFERS; k++) begin : g_buffer_enable_check
    logic load_here;
    logic read_here;
    logic write_here;
    logic unload_here;

    assign load_here   = load_valid_q && load_buffer_q == 2'(k);
    assign read_here   = read_valid_q && decode_buffer_q == 2'(k);
    assign write_here  = write_valid_q && decode_buffer_q == 2'(k);
    assign unload_here = unload_valid_q && unload_buffer_q == 2'(k);

    a_llr_banks_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_request[k].enable == ((load_here ? load_banks : '0) | (read_here ? read_enable : '0)))
    else $error("vx_soft_array: LLR store %0d enables banks %b", k, llr_request[k].enable);

    a_decision_banks_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        decision_request[k].enable == ((load_here ? load_banks : '0)
        | (write_here ? write_enable : '0) | (unload_here ? unload_banks : '0)))
    else
      $error("vx_soft_array: decision store %0d enables banks %b", k, decision_request[k].enable);
  end

  // the extrinsic read of half-iteration 0 is not requested
  for (genvar c = 0; c < NUM_EXT_COPIES; c++) begin : g_copy_enable_check
    logic read_here;
    logic write_here;

    assign read_here  = read_valid_q && read_ext_enable_q && read_ext_copy_q == 1'(c);
    assign write_here = write_valid_q && write_ext_enable_q && write_ext_copy_q == 1'(c);

    a_ext_banks_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        ext_request[c].enable == ((read_here ? read_enable : '0) | (write_here ? write_enable : '0)))
    else $error("vx_soft_array: extrinsic copy %0d enables banks %b", c, ext_request[c].enable);
  end

  // region maps
  vx_array_region_check read_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(read_valid_q),
      .region(read_region_q),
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
      .row_code(decode_row_code_q),
      .row_short(decode_row_short_q),
      .col_code(decode_col_code_q),
      .col_short(decode_col_short_q),
      .bank_enable(write_enable),
      .bank_addr(write_addr)
  );
`endif

endmodule
