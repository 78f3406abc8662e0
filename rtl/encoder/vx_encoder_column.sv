module vx_encoder_column (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  vx_pkg::code_e    row_code,
    input  vx_pkg::short_t   row_short,
    input  vx_pkg::code_e    col_code,
    input  vx_pkg::short_t   col_short,
    input  logic             depth_en,
    input  vx_pkg::code_e    depth_code,
    input  vx_pkg::short_t   depth_short,
    output vx_pkg::bit_req_t req,
    input  vx_pkg::bit_rsp_t rsp,
    output logic             done
);

  localparam int unsigned NUM_LANES = vx_pkg::NUM_BANKS;
  localparam int unsigned ROWS = vx_pkg::LANES;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned PAIR_W = 5;
  localparam int unsigned PARTIAL_N64 = 57 - 56;
  localparam int unsigned PARTIAL_N128 = 120 - 112;
  localparam int unsigned PARTIAL_N256 = 239 - 232;

  typedef enum logic [1:0] {
    IDLE,
    READ,
    DRAIN,
    WRITE
  } column_state_e;

  typedef struct packed {
    logic [STEP_W-1:0] last_read;
    logic [STEP_W-1:0] first_write;
    logic [STEP_W-1:0] last_write;
    logic [vx_pkg::POS_W-1:0] code_k;
  } steps_t;

  column_state_e state_q;
  logic depth_pass_q;
  logic [GROUP_W-1:0] group_q;
  logic [STEP_W-1:0] step_q;
  vx_pkg::plane_t plane_q;
  vx_pkg::bank_addr_t region_base_q;
  logic region_half_q;
  vx_pkg::bank_addr_t plane_base_q;
  logic plane_half_q;
  logic [PAIR_W-1:0] pair_q;
  logic [GROUP_W-1:0] word_q;
  vx_pkg::bank_addr_t pair_even_q;
  vx_pkg::bank_addr_t pair_odd_q;
  vx_pkg::bank_addr_t step_base_q;

  logic read_valid_q;
  logic [STEP_W-1:0] read_step_q;
  logic read_first_q;
  logic read_partial_q;
  logic read_depth_q;
  logic read_half_q;
  logic read_turn_q;
  logic [3:0] read_rotation_q;
  logic [NUM_LANES-1:0][15:0] remainder_q;
  logic [NUM_LANES-1:0] data_parity_q;

  // geometry of the block, registered while idle
  logic [5:0] line_words_q;
  logic [GROUP_W-1:0] last_group_q;
  logic half_group_q;
  steps_t column_steps_q;
  steps_t depth_steps_q;
  logic depth_en_q;
  vx_pkg::plane_t last_plane_q;
  logic odd_units_q;
  vx_pkg::bank_addr_t plane_words_q;
  logic [PAIR_W-1:0] last_pair_q;
  vx_pkg::bank_addr_t eight_plane_words_q;
  vx_pkg::bank_addr_t [ROWS-1:0] plane_offset_q;

  logic [5:0] setup_line_words;
  logic [GROUP_W-1:0] setup_last_group;
  logic setup_half_group;
  steps_t setup_column_steps;
  steps_t setup_depth_steps;
  vx_pkg::plane_t setup_last_plane;
  logic [5:0] setup_units;
  vx_pkg::bank_addr_t setup_plane_words;
  logic [PAIR_W-1:0] setup_last_pair;
  vx_pkg::bank_addr_t setup_eight_plane_words;
  vx_pkg::bank_addr_t [ROWS-1:0] setup_plane_offset;

  logic [STEP_W-1:0] last_read_step;
  logic [STEP_W-1:0] first_write_step;
  logic [STEP_W-1:0] last_write_step;
  vx_pkg::code_e lane_code;
  logic [3:0] rotation;
  logic [3:0] pair_turn;
  logic last_step;
  logic plane_end;
  vx_pkg::bank_addr_t next_plane_base;
  logic [ROWS-1:0] partial_rows;
  logic [ROWS-1:0] row_valid;
  logic [NUM_LANES-1:0][ROWS-1:0] lane_bits;
  logic [NUM_LANES-1:0][15:0] remainder_next;
  logic [NUM_LANES-1:0][31:0] tail;
  logic [1:0] tail_step;

  // steps of one parity pass
  // Region s holds rows 8s to 8s+7 in the column pass and planes 8s to 8s+7
  // in the depth pass. Shortening drops whole regions, so the steps are those
  // of the parent less the shortening, and the last region read keeps the
  // parent's count of data rows or planes.
  function automatic steps_t pass_steps(vx_pkg::code_e code, vx_pkg::short_t shortening);
    steps_t result;
    case (code)
      vx_pkg::CODE_N64: begin
        result.code_k = vx_pkg::POS_W'(57);
        result.last_read = STEP_W'(7);
        result.first_write = STEP_W'(7);
        result.last_write = STEP_W'(7);
      end
      vx_pkg::CODE_N128: begin
        result.code_k = vx_pkg::POS_W'(120);
        result.last_read = STEP_W'(14);
        result.first_write = STEP_W'(15);
        result.last_write = STEP_W'(15);
      end
      default: begin
        result.code_k = vx_pkg::POS_W'(239);
        result.last_read = STEP_W'(29);
        result.first_write = STEP_W'(29);
        result.last_write = STEP_W'(31);
      end
    endcase
    result.code_k = result.code_k - {shortening, 3'b000};
    result.last_read = result.last_read - STEP_W'(shortening);
    result.first_write = result.first_write - STEP_W'(shortening);
    result.last_write = result.last_write - STEP_W'(shortening);
    return result;
  endfunction

  // column groups are 16 columns of a plane, and with an odd n_r'/8 the last
  // group holds one word of columns
  always_comb begin
    setup_line_words = 6'(vx_pkg::line_words(row_code, row_short));
    setup_last_group = GROUP_W'((setup_line_words - 6'd1) >> 1);
    setup_half_group = setup_line_words[0];
    setup_column_steps = pass_steps(col_code, col_short);
    setup_depth_steps = pass_steps(depth_code, depth_short);
    setup_last_plane = depth_en ? vx_pkg::PLANE_W'(setup_depth_steps.code_k - 1'b1) : '0;
    setup_units = 6'(vx_pkg::line_words(col_code, col_short));
    setup_plane_words = vx_pkg::bank_addr_t'(setup_units[5:1]) *
        vx_pkg::bank_addr_t'(setup_line_words);
    setup_last_pair = PAIR_W'({setup_units, 2'b00} - 1'b1);
    setup_eight_plane_words = vx_pkg::bank_addr_t'({setup_units, 2'b00}) *
        vx_pkg::bank_addr_t'(setup_line_words);
    for (int unsigned k = 0; k < ROWS; k++) begin
      setup_plane_offset[k] = vx_pkg::bank_addr_t'((k * 32'(setup_units)) >> 1) *
          vx_pkg::bank_addr_t'(setup_line_words);
    end
  end

  // The geometry is registered while the pass is idle, because the end of
  // the pass starts the output pass within the cycle. The descriptor of the
  // back buffer does not change from the start to the end of the pass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_words_q <= '0;
      last_group_q <= '0;
      half_group_q <= 1'b0;
      column_steps_q <= '0;
      depth_steps_q <= '0;
      depth_en_q <= 1'b0;
      last_plane_q <= '0;
      odd_units_q <= 1'b0;
      plane_words_q <= '0;
      last_pair_q <= '0;
      eight_plane_words_q <= '0;
      plane_offset_q <= '0;
    end else if (state_q == IDLE) begin
      line_words_q <= setup_line_words;
      last_group_q <= setup_last_group;
      half_group_q <= setup_half_group;
      column_steps_q <= setup_column_steps;
      depth_steps_q <= setup_depth_steps;
      depth_en_q <= depth_en;
      last_plane_q <= setup_last_plane;
      odd_units_q <= setup_units[0];
      plane_words_q <= setup_plane_words;
      last_pair_q <= setup_last_pair;
      eight_plane_words_q <= setup_eight_plane_words;
      plane_offset_q <= setup_plane_offset;
    end
  end

  assign last_read_step = depth_pass_q ? depth_steps_q.last_read : column_steps_q.last_read;
  assign first_write_step = depth_pass_q ? depth_steps_q.first_write : column_steps_q.first_write;
  assign last_write_step = depth_pass_q ? depth_steps_q.last_write : column_steps_q.last_write;
  assign lane_code = depth_pass_q ? depth_code : col_code;
  assign last_step = (state_q == WRITE) && (step_q == last_write_step);
  assign plane_end = last_step && (group_q == last_group_q);

  // bank rotation of the plane in the column pass, 2z or 2 (z div 2) when
  // n_c'/8 is odd
  assign rotation = odd_units_q ? {plane_q[3:1], 1'b0} : {plane_q[2:0], 1'b0};

  // bank rotation of the row pair and word in the depth pass, 2g + 8j
  assign pair_turn = {pair_q[2] ^ word_q[0], pair_q[1:0], 1'b0};

  // the next plane starts n_c'/8 regions on
  assign next_plane_base = plane_base_q + plane_words_q +
      ((plane_half_q && odd_units_q) ? vx_pkg::bank_addr_t'(line_words_q) : '0);

  // sequence
  // The column pass runs plane by plane over groups of 16 columns, and the
  // depth pass of a 3D block follows it over slots of two rows by one word.
  // Each group or slot reads its data regions, drains and writes its parity
  // regions.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IDLE;
      depth_pass_q <= 1'b0;
      group_q <= '0;
      step_q <= '0;
      plane_q <= '0;
      region_base_q <= '0;
      region_half_q <= 1'b0;
      plane_base_q <= '0;
      plane_half_q <= 1'b0;
      pair_q <= '0;
      word_q <= '0;
      pair_even_q <= '0;
      pair_odd_q <= '0;
      step_base_q <= '0;
    end else begin
      case (state_q)
        IDLE: begin
          if (start) begin
            state_q <= READ;
            depth_pass_q <= 1'b0;
            group_q <= '0;
            step_q <= '0;
            plane_q <= '0;
            region_base_q <= '0;
            region_half_q <= 1'b0;
            plane_base_q <= '0;
            plane_half_q <= 1'b0;
            pair_q <= '0;
            word_q <= '0;
            pair_even_q <= '0;
            pair_odd_q <= '0;
            step_base_q <= '0;
          end
        end
        READ: begin
          if (step_q == last_read_step) begin
            state_q <= DRAIN;
          end else begin
            step_q <= step_q + 1'b1;
            step_base_q <= step_base_q + eight_plane_words_q;
            region_half_q <= !region_half_q;
            if (region_half_q) begin
              region_base_q <= region_base_q + vx_pkg::bank_addr_t'(line_words_q);
            end
          end
        end
        DRAIN: begin
          state_q <= WRITE;
          step_q  <= first_write_step;
          if (first_write_step != step_q) begin
            step_base_q   <= step_base_q + eight_plane_words_q;
            region_half_q <= !region_half_q;
            if (region_half_q) begin
              region_base_q <= region_base_q + vx_pkg::bank_addr_t'(line_words_q);
            end
          end
        end
        default: begin
          if (last_step) begin
            state_q <= READ;
            step_q <= '0;
            step_base_q <= '0;
            region_base_q <= plane_base_q;
            region_half_q <= plane_half_q;
            if (!depth_pass_q) begin
              if (group_q != last_group_q) begin
                group_q <= group_q + 1'b1;
              end else if (plane_q != last_plane_q) begin
                group_q <= '0;
                plane_q <= plane_q + 1'b1;
                plane_base_q <= next_plane_base;
                plane_half_q <= plane_half_q ^ odd_units_q;
                region_base_q <= next_plane_base;
                region_half_q <= plane_half_q ^ odd_units_q;
              end else if (depth_en_q) begin
                depth_pass_q <= 1'b1;
              end else begin
                state_q <= IDLE;
              end
            end else begin
              if (word_q != GROUP_W'(line_words_q - 1'b1)) begin
                word_q <= word_q + 1'b1;
              end else if (pair_q != last_pair_q) begin
                word_q <= '0;
                pair_q <= pair_q + 1'b1;
                if (pair_q[2:0] == 3'd7) begin
                  pair_even_q <= pair_even_q + vx_pkg::bank_addr_t'(line_words_q);
                end
                if (pair_q[2:0] == 3'd3) begin
                  pair_odd_q <= pair_odd_q + vx_pkg::bank_addr_t'(line_words_q);
                end
              end else begin
                state_q <= IDLE;
                depth_pass_q <= 1'b0;
              end
            end
          end else begin
            step_q <= step_q + 1'b1;
            step_base_q <= step_base_q + eight_plane_words_q;
            region_half_q <= !region_half_q;
            if (region_half_q) begin
              region_base_q <= region_base_q + vx_pkg::bank_addr_t'(line_words_q);
            end
          end
        end
      endcase
    end
  end

  assign done = (plane_end && (plane_q == last_plane_q) && !depth_en_q && !depth_pass_q) ||
      (last_step && depth_pass_q && (word_q == GROUP_W'(line_words_q - 1'b1)) &&
      (pair_q == last_pair_q));

  // read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_step_q <= '0;
      read_first_q <= 1'b0;
      read_partial_q <= 1'b0;
      read_depth_q <= 1'b0;
      read_half_q <= 1'b0;
      read_turn_q <= 1'b0;
      read_rotation_q <= '0;
    end else begin
      read_valid_q <= state_q == READ;
      read_step_q <= step_q;
      read_first_q <= step_q == '0;
      read_partial_q <= step_q == last_read_step;
      read_depth_q <= depth_pass_q;
      read_half_q <= region_half_q;
      read_turn_q <= odd_units_q && step_q[0];
      read_rotation_q <= depth_pass_q ? pair_turn : rotation;
    end
  end

  // lane select, rows or planes past k are stale and skipped
  // Only the last region read can hold such rows, so the division takes
  // eight rows or the constant count of that region. The banks are first
  // turned back by the rotation. In the column pass lane 8w+b takes bit b of
  // word w of rows 8s to 8s+7, and in the depth pass lane 8q+c takes column
  // 8j+c of row 2g+q in planes 8s to 8s+7.
  always_comb begin
    logic [NUM_LANES-1:0][ROWS-1:0] turned;
    logic [3:0] plane_bank;
    case (lane_code)
      vx_pkg::CODE_N64: partial_rows = ROWS'((1 << PARTIAL_N64) - 1);
      vx_pkg::CODE_N128: partial_rows = ROWS'((1 << PARTIAL_N128) - 1);
      default: partial_rows = ROWS'((1 << PARTIAL_N256) - 1);
    endcase
    row_valid = read_partial_q ? partial_rows : '1;
    for (int unsigned x = 0; x < NUM_LANES; x++) begin
      turned[x] = rsp.rdata[4'(x)+read_rotation_q];
    end
    for (int unsigned i = 0; i < ROWS; i++) begin
      plane_bank = odd_units_q ? {1'(i) ^ read_turn_q, 2'(i >> 1), 1'b0} : {3'(i), 1'b0};
      for (int unsigned w = 0; w < 2; w++) begin
        for (int unsigned b = 0; b < 8; b++) begin
          if (read_depth_q) begin
            lane_bits[8*w+b][i] = turned[plane_bank|4'(w)][b];
          end else begin
            lane_bits[8*w+b][i] = turned[i+8*(w^32'(read_half_q))][b];
          end
        end
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic [15:0] remainder_in;
    logic [15:0] full_remainder;
    logic [15:0] partial_remainder;

    assign remainder_in = read_first_q ? '0 : remainder_q[l];
    assign remainder_next[l] = read_partial_q ? partial_remainder : full_remainder;

    vx_encoder_divider #(
        .DATA_W(ROWS)
    ) full_divider (
        .code(lane_code),
        .state_in(remainder_in),
        .data(lane_bits[l]),
        .state_out(full_remainder)
    );

    vx_encoder_divider #(
        .DATA_W(ROWS),
        .USED_N64(ROWS'((1 << PARTIAL_N64) - 1)),
        .USED_N128(ROWS'((1 << PARTIAL_N128) - 1)),
        .USED_N256(ROWS'((1 << PARTIAL_N256) - 1))
    ) partial_divider (
        .code(lane_code),
        .state_in(remainder_in),
        .data(lane_bits[l]),
        .state_out(partial_remainder)
    );

    vx_encoder_parity_tail parity_tail (
        .code(lane_code),
        .remainder(remainder_q[l]),
        .data_parity(data_parity_q[l]),
        .tail(tail[l])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        remainder_q[l]   <= '0;
        data_parity_q[l] <= 1'b0;
      end else if (read_valid_q) begin
        remainder_q[l] <= remainder_next[l];
        data_parity_q[l] <= (read_first_q ? 1'b0 : data_parity_q[l]) ^
            (^(lane_bits[l] & row_valid));
      end
    end
  end

  // region requests
  // Row 8s+i is parent position 8(s+b)+i of its column, and plane 8s+k is
  // parent position 8(s+b)+k of its depth line, which selects the parity
  // tail bit. The second word of a half group lies outside the block.
  assign tail_step = step_q[1:0] + (depth_pass_q ? depth_short[1:0] : col_short[1:0]);

  vx_pkg::bank_addr_t slot_even_base;
  vx_pkg::bank_addr_t slot_odd_base;

  assign slot_even_base = pair_even_q + step_base_q + vx_pkg::bank_addr_t'(word_q);
  assign slot_odd_base  = pair_odd_q + step_base_q + vx_pkg::bank_addr_t'(word_q);

  always_comb begin
    req = '0;
    req.write = state_q == WRITE;
    for (int unsigned b = 0; b < vx_pkg::NUM_BANKS; b++) begin
      logic [3:0] column_turned;
      logic [3:0] depth_turned;
      logic [2:0] row;
      logic word;
      logic [2:0] plane;
      logic pair_row;
      logic [vx_pkg::POS_W-1:0] line_row;
      logic [vx_pkg::POS_W-1:0] line_plane;
      vx_pkg::bank_addr_t slot_base;
      logic [7:0] column_data;
      logic [7:0] depth_data;

      // column pass
      column_turned = 4'(b) - rotation;
      row = column_turned[2:0];
      word = column_turned[3] ^ region_half_q;
      line_row = {step_q, row};

      // depth pass
      depth_turned = 4'(b) - pair_turn;
      pair_row = depth_turned[0];
      plane = odd_units_q ? {depth_turned[2:1], depth_turned[3] ^ step_q[0]} : depth_turned[3:1];
      line_plane = {step_q, plane};
      slot_base = (odd_units_q && plane[0]) ? slot_odd_base : slot_even_base;

      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        column_data[bit_index] = tail[8*word+bit_index][{tail_step, row}];
        depth_data[bit_index]  = tail[8*32'(pair_row)+bit_index][{tail_step, plane}];
      end

      if (depth_pass_q) begin
        req.addr[b]  = plane_offset_q[plane] + slot_base;
        req.wdata[b] = depth_data;
        case (state_q)
          READ: req.enable[b] = 1'b1;
          WRITE: req.enable[b] = line_plane >= depth_steps_q.code_k;
          default: req.enable[b] = 1'b0;
        endcase
      end else begin
        req.addr[b]  = region_base_q + vx_pkg::bank_addr_t'({group_q, word});
        req.wdata[b] = column_data;
        case (state_q)
          READ: req.enable[b] = !(half_group_q && (group_q == last_group_q) && word);
          WRITE:
          req.enable[b] = (line_row >= column_steps_q.code_k) &&
              !(half_group_q && (group_q == last_group_q) && word);
          default: req.enable[b] = 1'b0;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == IDLE)
  else $error("vx_encoder_column: start while busy");

  for (genvar i = 0; i < ROWS; i++) begin : g_row_checks
    logic [vx_pkg::POS_W-1:0] read_code_k;

    assign read_code_k = read_depth_q ? depth_steps_q.code_k : column_steps_q.code_k;

    user_rows_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q |-> row_valid[i] == ({1'b0, read_step_q, 3'(i)} < {1'b0, read_code_k}))
    else $error("vx_encoder_column: row or plane %0d of step %0d taken wrongly", i, read_step_q);
  end

  geometry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q != IDLE |-> line_words_q == setup_line_words && last_group_q == setup_last_group
    && half_group_q == setup_half_group && column_steps_q == setup_column_steps
    && depth_en_q == depth_en && (!depth_en || depth_steps_q == setup_depth_steps
    && last_plane_q == setup_last_plane && odd_units_q == setup_units[0]
    && plane_words_q == setup_plane_words && last_pair_q == setup_last_pair
    && eight_plane_words_q == setup_eight_plane_words && plane_offset_q == setup_plane_offset))
  else $error("vx_encoder_column: descriptor changed during the pass");

  depth_only_in_3d :
  assert property (@(posedge clk) disable iff (!rst_n) depth_pass_q |-> depth_en_q)
  else $error("vx_encoder_column: depth pass of a 2D block");

  // a 3D block has at most 64 planes of at most 64 rows by 64 columns
  depth_geometry_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && depth_en |-> depth_code != vx_pkg::CODE_N256 && setup_units <= 6'd8
    && setup_line_words <= 6'd8 && 32'(setup_last_plane) < vx_pkg::line_n(
      depth_code, depth_short
  ))
  else $error("vx_encoder_column: 3D block outside the buffer");

  // every request is checked against the array map of flat row R = z n_c' + r,
  // bank (R + 8j + psi(z)) mod 16 and address (R div 16)(n_r'/8) + j
  for (genvar b = 0; b < vx_pkg::NUM_BANKS; b++) begin : g_bank_checks
    int unsigned plane;
    int unsigned row;
    int unsigned word;
    int unsigned flat_row;
    logic [3:0] rotation_of_plane;
    logic [3:0] turned_column;
    logic [3:0] turned_depth;

    always_comb begin
      turned_column = 4'(b) - rotation;
      turned_depth  = 4'(b) - pair_turn;
      if (depth_pass_q) begin
        plane = 8 * int'(step_q) + (odd_units_q ? int'({turned_depth[2:1], turned_depth[3] ^ step_q[0]})
            : int'(turned_depth[3:1]));
        row = 2 * int'(pair_q) + int'(turned_depth[0]);
        word = int'(word_q);
      end else begin
        plane = int'(plane_q);
        row   = 8 * int'(step_q) + int'(turned_column[2:0]);
        word  = 2 * int'(group_q) + int'(1'(turned_column[3] ^ region_half_q));
      end
      flat_row = plane * vx_pkg::line_n(col_code, col_short) + row;
      rotation_of_plane = vx_pkg::plane_rotation(vx_pkg::plane_t'(plane), col_code, col_short);
    end

    requests_within_block :
    assert property (@(posedge clk) disable iff (!rst_n) req.enable[b] |-> row < vx_pkg::line_n(
        col_code, col_short
    ) && word < 32'(line_words_q) && (plane == 0 || depth_en_q && plane < vx_pkg::line_n(
        depth_code, depth_short
    )))
    else
      $error(
          "vx_encoder_column: bank %0d requests plane %0d row %0d word %0d", b, plane, row, word
      );

    requests_on_array_map :
    assert property (@(posedge clk) disable iff (!rst_n) req.enable[b] |-> vx_pkg::flat_word_bank(
        flat_row, word, rotation_of_plane
    ) == 4'(b) && 32'(req.addr[b]) == (flat_row >> 4) * 32'(line_words_q) + word)
    else
      $error(
          "vx_encoder_column: bank %0d address %0d for plane %0d row %0d word %0d",
          b,
          req.addr[b],
          plane,
          row,
          word
      );

    parity_only_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      req.enable[b] && req.write |-> (depth_pass_q ? plane >= 32'(depth_steps_q.code_k)
        : row >= 32'(column_steps_q.code_k)))
    else $error("vx_encoder_column: data of plane %0d row %0d overwritten", plane, row);
  end

  parity_rows_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == WRITE |-> step_q >= first_write_step && step_q <= last_write_step)
  else $error("vx_encoder_column: write outside the parity rows");
`endif

endmodule
