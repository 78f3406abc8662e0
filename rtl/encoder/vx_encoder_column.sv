module vx_encoder_column (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  vx_pkg::code_e    row_code,
    input  vx_pkg::short_t   row_short,
    input  vx_pkg::code_e    col_code,
    input  vx_pkg::short_t   col_short,
    output vx_pkg::bit_req_t req,
    input  vx_pkg::bit_rsp_t rsp,
    output logic             done
);

  localparam int unsigned NUM_LANES = vx_pkg::NUM_BANKS;
  localparam int unsigned ROWS = vx_pkg::LANES;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned PARTIAL_N64 = 57 - 56;
  localparam int unsigned PARTIAL_N128 = 120 - 112;
  localparam int unsigned PARTIAL_N256 = 239 - 232;

  typedef enum logic [1:0] {
    IDLE,
    READ,
    DRAIN,
    WRITE
  } column_state_e;

  column_state_e state_q;
  logic [GROUP_W-1:0] group_q;
  logic [STEP_W-1:0] step_q;
  vx_pkg::bank_addr_t region_base_q;
  logic read_valid_q;
  logic [STEP_W-1:0] read_step_q;
  logic read_first_q;
  logic read_partial_q;
  logic [NUM_LANES-1:0][15:0] remainder_q;
  logic [NUM_LANES-1:0] data_parity_q;

  logic [5:0] line_words_q;
  logic [GROUP_W-1:0] last_group_q;
  logic half_group_q;
  logic [STEP_W-1:0] last_read_step_q;
  logic [STEP_W-1:0] first_write_step_q;
  logic [STEP_W-1:0] last_write_step_q;
  logic [vx_pkg::POS_W-1:0] code_k_q;

  logic [5:0] setup_line_words;
  logic [GROUP_W-1:0] setup_last_group;
  logic setup_half_group;
  logic [STEP_W-1:0] setup_last_read_step;
  logic [STEP_W-1:0] setup_first_write_step;
  logic [STEP_W-1:0] setup_last_write_step;
  logic [vx_pkg::POS_W-1:0] setup_code_k;

  logic [ROWS-1:0] partial_rows;
  logic [ROWS-1:0] row_valid;
  logic [NUM_LANES-1:0][ROWS-1:0] lane_bits;
  logic [NUM_LANES-1:0][15:0] remainder_next;
  logic [NUM_LANES-1:0][31:0] tail;
  logic [1:0] tail_step;

  // region s holds rows 8s to 8s+7 of columns 16g to 16g+15
  // Shortening drops whole regions, so the column steps are those of the
  // parent less the column shortening, and the last region keeps the
  // parent's count of user rows. With an odd n_r'/8 the last group holds
  // one word of columns.
  always_comb begin
    setup_line_words = 6'(vx_pkg::line_words(row_code, row_short));
    setup_last_group = GROUP_W'((setup_line_words - 6'd1) >> 1);
    setup_half_group = setup_line_words[0];
    case (col_code)
      vx_pkg::CODE_N64: begin
        setup_code_k = vx_pkg::POS_W'(57);
        setup_last_read_step = STEP_W'(7);
        setup_first_write_step = STEP_W'(7);
        setup_last_write_step = STEP_W'(7);
      end
      vx_pkg::CODE_N128: begin
        setup_code_k = vx_pkg::POS_W'(120);
        setup_last_read_step = STEP_W'(14);
        setup_first_write_step = STEP_W'(15);
        setup_last_write_step = STEP_W'(15);
      end
      default: begin
        setup_code_k = vx_pkg::POS_W'(239);
        setup_last_read_step = STEP_W'(29);
        setup_first_write_step = STEP_W'(29);
        setup_last_write_step = STEP_W'(31);
      end
    endcase
    setup_code_k = setup_code_k - {col_short, 3'b000};
    setup_last_read_step = setup_last_read_step - STEP_W'(col_short);
    setup_first_write_step = setup_first_write_step - STEP_W'(col_short);
    setup_last_write_step = setup_last_write_step - STEP_W'(col_short);
  end

  // The geometry is registered while the pass is idle, because the end of
  // the pass starts the output pass within the cycle. The descriptor of the
  // back buffer does not change from the start to the end of the pass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_words_q <= '0;
      last_group_q <= '0;
      half_group_q <= 1'b0;
      last_read_step_q <= '0;
      first_write_step_q <= '0;
      last_write_step_q <= '0;
      code_k_q <= '0;
    end else if (state_q == IDLE) begin
      line_words_q <= setup_line_words;
      last_group_q <= setup_last_group;
      half_group_q <= setup_half_group;
      last_read_step_q <= setup_last_read_step;
      first_write_step_q <= setup_first_write_step;
      last_write_step_q <= setup_last_write_step;
      code_k_q <= setup_code_k;
    end
  end

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IDLE;
      group_q <= '0;
      step_q <= '0;
      region_base_q <= '0;
      read_valid_q <= 1'b0;
      read_step_q <= '0;
      read_first_q <= 1'b0;
      read_partial_q <= 1'b0;
    end else begin
      read_valid_q <= state_q == READ;
      read_step_q <= step_q;
      read_first_q <= step_q == '0;
      read_partial_q <= step_q == last_read_step_q;
      case (state_q)
        IDLE: begin
          if (start) begin
            state_q <= READ;
            group_q <= '0;
            step_q <= '0;
            region_base_q <= '0;
          end
        end
        READ: begin
          if (step_q == last_read_step_q) begin
            state_q <= DRAIN;
          end else begin
            step_q <= step_q + 1'b1;
            if (step_q[0]) begin
              region_base_q <= region_base_q + vx_pkg::bank_addr_t'(line_words_q);
            end
          end
        end
        DRAIN: begin
          state_q <= WRITE;
          step_q  <= first_write_step_q;
          if (first_write_step_q != step_q && step_q[0]) begin
            region_base_q <= region_base_q + vx_pkg::bank_addr_t'(line_words_q);
          end
        end
        default: begin
          if (step_q == last_write_step_q) begin
            step_q <= '0;
            region_base_q <= '0;
            if (group_q == last_group_q) begin
              state_q <= IDLE;
            end else begin
              state_q <= READ;
              group_q <= group_q + 1'b1;
            end
          end else begin
            step_q <= step_q + 1'b1;
            if (step_q[0]) begin
              region_base_q <= region_base_q + vx_pkg::bank_addr_t'(line_words_q);
            end
          end
        end
      endcase
    end
  end

  assign done = (state_q == WRITE) && (step_q == last_write_step_q) && (group_q == last_group_q);

  // lane select of the region, rows past k_c are stale and skipped
  // Only the last region of a column can hold such rows, so the division
  // takes eight rows or the constant count of that region.
  always_comb begin
    case (col_code)
      vx_pkg::CODE_N64: partial_rows = ROWS'((1 << PARTIAL_N64) - 1);
      vx_pkg::CODE_N128: partial_rows = ROWS'((1 << PARTIAL_N128) - 1);
      default: partial_rows = ROWS'((1 << PARTIAL_N256) - 1);
    endcase
    row_valid = read_partial_q ? partial_rows : '1;
    for (int unsigned i = 0; i < ROWS; i++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        for (int unsigned b = 0; b < 8; b++) begin
          lane_bits[8*w+b][i] = rsp.rdata[i+8*(w^32'(read_step_q[0]))][b];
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
        .code(col_code),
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
        .code(col_code),
        .state_in(remainder_in),
        .data(lane_bits[l]),
        .state_out(partial_remainder)
    );

    vx_encoder_parity_tail parity_tail (
        .code(col_code),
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
  // Row 8s+i is parent position 8(s+b)+i of its column, which selects the
  // parity tail bit. The second word of a half group lies outside the block.
  assign tail_step = step_q[1:0] + col_short[1:0];

  always_comb begin
    req = '0;
    req.write = state_q == WRITE;
    for (int unsigned b = 0; b < vx_pkg::NUM_BANKS; b++) begin
      logic [2:0] row;
      logic word;
      logic [vx_pkg::POS_W-1:0] line_row;
      row = 3'(b);
      word = 1'(b >> 3) ^ step_q[0];
      line_row = {step_q, row};
      req.addr[b] = region_base_q + vx_pkg::bank_addr_t'({group_q, word});
      case (state_q)
        READ: req.enable[b] = !(half_group_q && (group_q == last_group_q) && word);
        WRITE:
        req.enable[b] = (line_row >= code_k_q) && !(half_group_q && (group_q == last_group_q) && word);
        default: req.enable[b] = 1'b0;
      endcase
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        req.wdata[b][bit_index] = tail[8*word+bit_index][{tail_step, row}];
      end
    end
  end

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == IDLE)
  else $error("vx_encoder_column: start while busy");

  for (genvar i = 0; i < ROWS; i++) begin : g_row_checks
    user_rows_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q |-> row_valid[i] == ({1'b0, read_step_q, 3'(i)} < {1'b0, code_k_q}))
    else $error("vx_encoder_column: row %0d of step %0d taken wrongly", i, read_step_q);
  end

  geometry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q != IDLE |-> line_words_q == setup_line_words && last_group_q == setup_last_group
    && half_group_q == setup_half_group && last_read_step_q == setup_last_read_step
    && first_write_step_q == setup_first_write_step
    && last_write_step_q == setup_last_write_step && code_k_q == setup_code_k)
  else $error("vx_encoder_column: descriptor changed during the pass");

  region_base_follows_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q != IDLE |-> region_base_q == vx_pkg::bank_addr_t'(32'(step_q >> 1) * 32'(line_words_q)))
  else $error("vx_encoder_column: region base %0d at step %0d", region_base_q, step_q);

  for (genvar b = 0; b < vx_pkg::NUM_BANKS; b++) begin : g_bank_checks
    // shortened row and word of each request, which must lie in the block
    logic [vx_pkg::POS_W:0] request_row;
    logic [6:0] request_word;

    assign request_row  = {1'b0, step_q, 3'(b)};
    assign request_word = 7'({group_q, 1'b0}) + 7'(((b >> 3) & 1) ^ 32'(step_q[0]));

    requests_within_block :
    assert property (@(posedge clk) disable iff (!rst_n)
      req.enable[b] |-> request_row < 9'(vx_pkg::line_n(
        col_code, col_short
    )) && request_word < 7'(line_words_q))
    else
      $error("vx_encoder_column: bank %0d requests row %0d word %0d", b, request_row, request_word);
  end

  parity_rows_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == WRITE |-> step_q >= first_write_step_q && step_q <= last_write_step_q)
  else $error("vx_encoder_column: write outside the parity rows");
`endif

endmodule
