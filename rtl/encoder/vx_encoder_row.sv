module vx_encoder_row (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    active,
    input  logic                    buffer,
    input  vx_pkg::code_e           row_code,
    input  vx_pkg::short_t          row_short,
    input  vx_pkg::short_t          next_row_short,
    input  vx_pkg::code_e           col_code,
    input  vx_pkg::short_t          col_short,
    input  logic                    depth_en,
    input  vx_pkg::code_e           depth_code,
    input  vx_pkg::short_t          depth_short,
    input  logic             [15:0] fifo_bits,
    input  logic             [ 6:0] fifo_count,
    input  logic             [ 6:0] fifo_count_next,
    output logic                    take_valid,
    output logic             [ 4:0] need,
    output logic                    block_issued,
    output logic                    block_written,
    output logic                    write_buffer,
    output vx_pkg::bit_req_t        write_req
);

  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNK_INDEX_W = 4;
  localparam int unsigned PARTIAL_N64 = 57 - 48;
  localparam int unsigned PARTIAL_N128 = 120 - 112;
  localparam int unsigned PARTIAL_N256 = 239 - 224;

  typedef enum logic [1:0] {
    CHUNK_FULL,
    CHUNK_HALF,
    CHUNK_PARTIAL,
    CHUNK_PARITY
  } chunk_kind_e;

  logic [vx_pkg::POS_W-1:0] row_q;
  vx_pkg::plane_t plane_q;
  logic [3:0] flat_low_q;
  vx_pkg::bank_addr_t row_base_q;
  logic [CHUNK_INDEX_W-1:0] chunk_q;
  chunk_kind_e kind_q;
  logic first_chunk_q;
  logic [15:0] remainder_q;
  logic data_parity_q;

  logic [CHUNK_INDEX_W-1:0] last_chunk;
  logic [CHUNK_INDEX_W-1:0] first_chunk;
  logic [CHUNK_INDEX_W-1:0] restart_chunk;
  chunk_kind_e restart_kind;
  logic [4:0] restart_need;
  logic [CHUNK_W-1:0] restart_mask;
  logic [5:0] line_words;
  logic restart;
  logic [CHUNK_INDEX_W-1:0] partial_chunk;
  logic [4:0] partial_need;
  logic [CHUNK_W-1:0] partial_mask;
  logic [vx_pkg::POS_W-1:0] last_row;
  vx_pkg::plane_t last_plane;
  logic [4:0] plane_gap;
  logic [4:0] gap_sum;
  logic [3:0] rotation;
  logic [CHUNK_INDEX_W-1:0] next_chunk;
  chunk_kind_e next_kind;
  logic step;
  logic [4:0] need_q;
  logic [CHUNK_W-1:0] need_mask_q;
  logic enough_q;
  logic [4:0] need_next;
  logic [4:0] next_need;
  logic [CHUNK_W-1:0] next_mask;
  logic [CHUNK_W-1:0] chunk_data;
  logic [15:0] remainder_in;
  logic [15:0] full_remainder;
  logic [15:0] partial_remainder;
  logic [15:0] half_remainder;
  logic [15:0] remainder_next;

  // write stage
  logic write_valid_q;
  logic write_last_q;
  logic [3:0] write_bank_q;
  logic [CHUNK_INDEX_W-1:0] write_chunk_q;
  logic write_half_q;
  vx_pkg::short_t write_row_short_q;
  vx_pkg::bank_addr_t write_addr_q;
  logic [CHUNK_W-1:0] write_data_q;
  vx_pkg::code_e write_code_q;
  logic write_buffer_q;
  logic [31:0] tail;
  logic [CHUNK_W-1:0] line_bits;

  // chunk c holds positions 16c to 16c+15 of the parent line
  // A shortened line is the parent line without its first 8s positions, which
  // are zero data. Chunks start at s/2, and for an odd s that first chunk is
  // a half chunk of 8 user bits. Chunks before partial_chunk hold 16 user
  // bits, partial_chunk holds the last partial_need user bits and any chunk
  // after it parity only.
  always_comb begin
    case (row_code)
      vx_pkg::CODE_N64: begin
        last_chunk = CHUNK_INDEX_W'(3);
        partial_chunk = CHUNK_INDEX_W'(3);
        partial_need = 5'(PARTIAL_N64);
      end
      vx_pkg::CODE_N128: begin
        last_chunk = CHUNK_INDEX_W'(7);
        partial_chunk = CHUNK_INDEX_W'(7);
        partial_need = 5'(PARTIAL_N128);
      end
      default: begin
        last_chunk = CHUNK_INDEX_W'(15);
        partial_chunk = CHUNK_INDEX_W'(14);
        partial_need = 5'(PARTIAL_N256);
      end
    endcase
    case (col_code)
      vx_pkg::CODE_N64: begin
        last_row  = vx_pkg::POS_W'(56) - {col_short, 3'b000};
        plane_gap = 5'(64 - 56);
      end
      vx_pkg::CODE_N128: begin
        last_row  = vx_pkg::POS_W'(119) - {col_short, 3'b000};
        plane_gap = 5'(128 - 119);
      end
      default: begin
        last_row  = vx_pkg::POS_W'(238) - {col_short, 3'b000};
        plane_gap = 5'(256 - 238);
      end
    endcase
    // a 3D block never has a (256,239) depth code
    case (depth_code)
      vx_pkg::CODE_N64: last_plane = vx_pkg::PLANE_W'(8'(56) - {depth_short, 3'b000});
      default: last_plane = vx_pkg::PLANE_W'(8'(119) - {depth_short, 3'b000});
    endcase
    if (!depth_en) begin
      last_plane = '0;
    end
    first_chunk = CHUNK_INDEX_W'(row_short >> 1);
    line_words  = 6'({last_chunk, 1'b1}) + 6'd1 - 6'(row_short);
  end

  // first chunk of the next block, loaded between blocks
  always_comb begin
    restart_chunk = CHUNK_INDEX_W'(next_row_short >> 1);
    if (next_row_short[0]) begin
      restart_kind = CHUNK_HALF;
      restart_need = 5'(CHUNK_W / 2);
      restart_mask = CHUNK_W'({(CHUNK_W / 2) {1'b1}});
    end else begin
      restart_kind = CHUNK_FULL;
      restart_need = 5'(CHUNK_W);
      restart_mask = '1;
    end
  end

  assign partial_mask = CHUNK_W'((17'd1 << partial_need) - 17'd1);

  // user bits of the next chunk, kept in flops for the take
  always_comb begin
    case (next_kind)
      CHUNK_FULL: begin
        next_need = 5'(CHUNK_W);
        next_mask = '1;
      end
      CHUNK_HALF: begin
        next_need = 5'(CHUNK_W / 2);
        next_mask = CHUNK_W'({(CHUNK_W / 2) {1'b1}});
      end
      CHUNK_PARTIAL: begin
        next_need = partial_need;
        next_mask = partial_mask;
      end
      default: begin
        next_need = '0;
        next_mask = '0;
      end
    endcase
  end

  // The take is decided from a flag registered a cycle earlier, because it
  // selects the whole bit fifo of the input stage within the cycle.
  assign need = need_q;
  assign step = active && enough_q;
  assign take_valid = step;
  assign chunk_data = (kind_q == CHUNK_HALF) ? {fifo_bits[7:0], 8'h00} : fifo_bits & need_mask_q;
  assign block_issued = step && (chunk_q == last_chunk) && (row_q == last_row) &&
      (plane_q == last_plane);
  assign restart = !active || block_issued;

  // kind of the next chunk, which is the first of the next row after the last chunk
  always_comb begin
    next_chunk = (chunk_q == last_chunk) ? first_chunk : chunk_q + 1'b1;
    if ((next_chunk == first_chunk) && row_short[0]) begin
      next_kind = CHUNK_HALF;
    end else if (next_chunk < partial_chunk) begin
      next_kind = CHUNK_FULL;
    end else if (next_chunk == partial_chunk) begin
      next_kind = CHUNK_PARTIAL;
    end else begin
      next_kind = CHUNK_PARITY;
    end
  end

  // first row of the next plane, n_c' - k_c' + 1 flat rows on
  // The gap is below 16 for every column code of a 3D block, so the row base
  // steps at most once.
  assign gap_sum = 5'(flat_low_q) + plane_gap;

  // plane rotation of the bank, 2z or 2 (z div 2) when n_c'/8 is odd
  assign rotation = col_short[0] ? {plane_q[3:1], 1'b0} : {plane_q[2:0], 1'b0};

  // division by the row generator
  assign remainder_in = first_chunk_q ? '0 : remainder_q;

  vx_encoder_divider #(
      .DATA_W(CHUNK_W)
  ) full_divider (
      .code(row_code),
      .state_in(remainder_in),
      .data(fifo_bits),
      .state_out(full_remainder)
  );

  vx_encoder_divider #(
      .DATA_W(CHUNK_W),
      .USED_N64(CHUNK_W'((1 << PARTIAL_N64) - 1)),
      .USED_N128(CHUNK_W'((1 << PARTIAL_N128) - 1)),
      .USED_N256(CHUNK_W'((1 << PARTIAL_N256) - 1))
  ) partial_divider (
      .code(row_code),
      .state_in(remainder_in),
      .data(fifo_bits),
      .state_out(partial_remainder)
  );

  // the zeros ahead of a half chunk leave the remainder at zero
  vx_encoder_divider #(
      .DATA_W(CHUNK_W / 2)
  ) half_divider (
      .code(row_code),
      .state_in('0),
      .data(fifo_bits[7:0]),
      .state_out(half_remainder)
  );

  always_comb begin
    case (kind_q)
      CHUNK_FULL: remainder_next = full_remainder;
      CHUNK_HALF: remainder_next = half_remainder;
      CHUNK_PARTIAL: remainder_next = partial_remainder;
      default: remainder_next = remainder_in;
    endcase
  end

  // need of the next cycle, which the take flag is compared with
  always_comb begin
    if (restart) begin
      need_next = restart_need;
    end else if (step) begin
      need_next = next_need;
    end else begin
      need_next = need_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
      plane_q <= '0;
      flat_low_q <= '0;
      row_base_q <= '0;
      chunk_q <= '0;
      kind_q <= CHUNK_FULL;
      need_q <= 5'(CHUNK_W);
      enough_q <= 1'b0;
      need_mask_q <= '1;
      first_chunk_q <= 1'b1;
      remainder_q <= '0;
      data_parity_q <= 1'b0;
    end else begin
      if (step) begin
        remainder_q   <= remainder_next;
        data_parity_q <= (first_chunk_q ? 1'b0 : data_parity_q) ^ (^chunk_data);
        if (chunk_q == last_chunk) begin
          if (row_q != last_row) begin
            row_q <= row_q + 1'b1;
            flat_low_q <= flat_low_q + 1'b1;
            if (flat_low_q == 4'd15) begin
              row_base_q <= row_base_q + vx_pkg::bank_addr_t'(line_words);
            end
          end else if (plane_q != last_plane) begin
            row_q <= '0;
            plane_q <= plane_q + 1'b1;
            flat_low_q <= gap_sum[3:0];
            if (gap_sum[4]) begin
              row_base_q <= row_base_q + vx_pkg::bank_addr_t'(line_words);
            end
          end else begin
            row_q <= '0;
            plane_q <= '0;
            flat_low_q <= '0;
            row_base_q <= '0;
          end
        end
      end

      need_q   <= need_next;
      enough_q <= fifo_count_next >= 7'(need_next);

      // the next block may have another shortening, so its first chunk is
      // loaded from the ring while the pass waits and at the end of a block
      if (restart) begin
        chunk_q <= restart_chunk;
        kind_q <= restart_kind;
        need_mask_q <= restart_mask;
        first_chunk_q <= 1'b1;
      end else if (step) begin
        chunk_q <= next_chunk;
        kind_q <= next_kind;
        need_mask_q <= next_mask;
        first_chunk_q <= next_chunk == first_chunk;
      end
    end
  end

  // write stage, which sees the remainder after its own chunk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_last_q <= 1'b0;
      write_bank_q <= '0;
      write_chunk_q <= '0;
      write_half_q <= 1'b0;
      write_row_short_q <= '0;
      write_addr_q <= '0;
      write_data_q <= '0;
      write_code_q <= vx_pkg::CODE_N64;
      write_buffer_q <= 1'b0;
    end else begin
      write_valid_q <= step;
      write_last_q  <= block_issued;
      if (step) begin
        write_bank_q <= flat_low_q + rotation;
        write_chunk_q <= chunk_q;
        write_half_q <= kind_q == CHUNK_HALF;
        write_row_short_q <= row_short;
        write_addr_q <= row_base_q + vx_pkg::bank_addr_t'({chunk_q, 1'b0}) -
            vx_pkg::bank_addr_t'(row_short);
        write_data_q <= chunk_data;
        write_code_q <= row_code;
        write_buffer_q <= buffer;
      end
    end
  end

  vx_encoder_parity_tail parity_tail (
      .code(write_code_q),
      .remainder(remainder_q),
      .data_parity(data_parity_q),
      .tail(tail)
  );

  always_comb begin
    logic [vx_pkg::POS_W-1:0] position;
    logic [vx_pkg::POS_W-1:0] write_k;
    case (write_code_q)
      vx_pkg::CODE_N64: write_k = vx_pkg::POS_W'(57);
      vx_pkg::CODE_N128: write_k = vx_pkg::POS_W'(120);
      default: write_k = vx_pkg::POS_W'(239);
    endcase
    for (int unsigned t = 0; t < CHUNK_W; t++) begin
      position = {write_chunk_q, 4'(t)};
      line_bits[t] = (position < write_k) ? write_data_q[t] : tail[position[4:0]];
    end
  end

  // parent words 2c and 2c+1 are words 2c-s and 2c+1-s of the line
  // For an odd s they sit in banks R+8 and R, turned by the plane rotation.
  // The half chunk writes only its odd word, because word 2c-s is dropped and
  // its address would alias the last word of the row before.
  always_comb begin
    logic [3:0] even_bank;
    logic [3:0] odd_bank;
    even_bank = {write_bank_q[3] ^ write_row_short_q[0], write_bank_q[2:0]};
    odd_bank = even_bank ^ 4'd8;
    write_req = '0;
    write_req.write = 1'b1;
    write_req.enable[even_bank] = write_valid_q && !write_half_q;
    write_req.enable[odd_bank] = write_valid_q;
    write_req.addr[even_bank] = write_addr_q;
    write_req.addr[odd_bank] = write_addr_q + 1'b1;
    write_req.wdata[even_bank] = line_bits[7:0];
    write_req.wdata[odd_bank] = line_bits[15:8];
  end

  assign block_written = write_valid_q && write_last_q;
  assign write_buffer  = write_buffer_q;

`ifndef SYNTHESIS
  take_only_available :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> 7'(need) <= fifo_count)
  else $error("vx_encoder_row: take beyond the bit fifo");

  enough_follows_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) enough_q == (fifo_count >= 7'(need)))
  else $error("vx_encoder_row: take flag differs from the bit fifo level");

  // user bits of the chunk counted from 8s and k
  logic [9:0] data_end;
  logic [9:0] data_begin;
  logic [4:0] expected_need;

  always_comb begin
    data_end = 10'(vx_pkg::code_k(row_code));
    if (data_end > 10'({chunk_q, 4'b0000}) + 10'(CHUNK_W)) begin
      data_end = 10'({chunk_q, 4'b0000}) + 10'(CHUNK_W);
    end
    data_begin = 10'({chunk_q, 4'b0000});
    if (data_begin < 10'({row_short, 3'b000})) begin
      data_begin = 10'({row_short, 3'b000});
    end
    expected_need = (data_end > data_begin) ? 5'(data_end - data_begin) : '0;
  end

  chunk_flops_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
    active |-> first_chunk_q == (chunk_q == first_chunk) && chunk_q >= first_chunk
    && need == expected_need && (kind_q == CHUNK_HALF) == (first_chunk_q && row_short[0])
    && need_mask_q == CHUNK_W'((17'd1 << expected_need) - 17'd1))
  else
    $error("vx_encoder_row: need of %0d at chunk %0d, expected %0d", need, chunk_q, expected_need);

  // shortened word index of each written word, which must lie in the row
  logic [6:0] written_word;

  assign written_word = 7'({write_chunk_q, 1'b0}) - 7'(write_row_short_q);

  words_within_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid_q |-> (write_half_q || !written_word[6])
    && 7'(written_word + 7'd1) < 7'(vx_pkg::line_words(
      write_code_q, write_row_short_q
  )))
  else $error("vx_encoder_row: word %0d written outside the row", written_word);

  row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    active |-> row_q <= last_row && plane_q <= last_plane)
  else $error("vx_encoder_row: row %0d of plane %0d beyond the user rows", row_q, plane_q);

  // flat row z n_c' + r, its row base and its bank rotation
  int unsigned flat_row;

  assign flat_row = int'(plane_q) * vx_pkg::line_n(col_code, col_short) + int'(row_q);

  flat_row_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    active |-> flat_low_q == 4'(flat_row) && 32'(row_base_q) == (flat_row >> 4) * 32'(line_words)
    && rotation == vx_pkg::plane_rotation(
      plane_q, col_code, col_short
  ))
  else $error("vx_encoder_row: flat row %0d tracked wrongly", flat_row);

  plane_gap_below_group :
  assert property (@(posedge clk) disable iff (!rst_n) active && depth_en |-> plane_gap < 5'd16)
  else $error("vx_encoder_row: column code of a 3D block with a plane gap of %0d", plane_gap);
`endif

endmodule
