module vx_encoder_row (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    active,
    input  logic                    buffer,
    input  vx_pkg::code_e           row_code,
    input  vx_pkg::code_e           col_code,
    input  logic             [15:0] fifo_bits,
    input  logic             [ 6:0] fifo_count,
    output logic             [ 4:0] take,
    output logic                    block_issued,
    output logic                    block_written,
    output logic                    write_buffer,
    output vx_pkg::bit_req_t        write_req
);

  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNK_INDEX_W = 4;

  logic [vx_pkg::POS_W-1:0] row_q;
  logic [CHUNK_INDEX_W-1:0] chunk_q;
  logic [15:0] remainder_q;
  logic data_parity_q;

  logic [CHUNK_INDEX_W-1:0] last_chunk;
  logic [vx_pkg::POS_W-1:0] last_row;
  logic [9:0] data_left;
  logic [4:0] need;
  logic [CHUNK_W-1:0] need_mask;
  logic step;
  logic [CHUNK_W-1:0] chunk_data;
  logic [15:0] remainder_in;
  logic [15:0] remainder_next;

  // write stage
  logic write_valid_q;
  logic write_last_q;
  logic [vx_pkg::POS_W-1:0] write_row_q;
  logic [CHUNK_INDEX_W-1:0] write_chunk_q;
  logic [CHUNK_W-1:0] write_data_q;
  vx_pkg::code_e write_code_q;
  logic write_buffer_q;
  logic [31:0] tail;
  logic [CHUNK_W-1:0] line_bits;
  logic [vx_pkg::POS_W-1:0] code_k;

  // chunk c holds line positions 16c to 16c+15
  always_comb begin
    case (row_code)
      vx_pkg::CODE_N64: begin
        last_chunk = CHUNK_INDEX_W'(3);
        code_k = vx_pkg::POS_W'(57);
      end
      vx_pkg::CODE_N128: begin
        last_chunk = CHUNK_INDEX_W'(7);
        code_k = vx_pkg::POS_W'(120);
      end
      default: begin
        last_chunk = CHUNK_INDEX_W'(15);
        code_k = vx_pkg::POS_W'(239);
      end
    endcase
    case (col_code)
      vx_pkg::CODE_N64: last_row = vx_pkg::POS_W'(56);
      vx_pkg::CODE_N128: last_row = vx_pkg::POS_W'(119);
      default: last_row = vx_pkg::POS_W'(238);
    endcase
  end

  // user bits of this chunk
  assign data_left = 10'(code_k) - 10'({chunk_q, 4'b0000});
  always_comb begin
    if (data_left[9]) begin
      need = '0;
    end else if (data_left >= 10'(CHUNK_W)) begin
      need = 5'(CHUNK_W);
    end else begin
      need = data_left[4:0];
    end
  end
  assign need_mask = CHUNK_W'((17'd1 << need) - 17'd1);
  assign step = active && (fifo_count >= 7'(need));
  assign take = step ? need : '0;
  assign chunk_data = fifo_bits & need_mask;
  assign block_issued = step && (chunk_q == last_chunk) && (row_q == last_row);

  // division by the row generator
  assign remainder_in = (chunk_q == '0) ? '0 : remainder_q;

  vx_encoder_divider #(
      .DATA_W(CHUNK_W)
  ) divider (
      .code(row_code),
      .state_in(remainder_in),
      .data(chunk_data),
      .data_valid(need_mask),
      .state_out(remainder_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
      chunk_q <= '0;
      remainder_q <= '0;
      data_parity_q <= 1'b0;
    end else if (step) begin
      remainder_q   <= remainder_next;
      data_parity_q <= ((chunk_q == '0) ? 1'b0 : data_parity_q) ^ (^chunk_data);
      if (chunk_q == last_chunk) begin
        chunk_q <= '0;
        row_q   <= (row_q == last_row) ? '0 : row_q + 1'b1;
      end else begin
        chunk_q <= chunk_q + 1'b1;
      end
    end
  end

  // write stage, which sees the remainder after its own chunk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_last_q <= 1'b0;
      write_row_q <= '0;
      write_chunk_q <= '0;
      write_data_q <= '0;
      write_code_q <= vx_pkg::CODE_N64;
      write_buffer_q <= 1'b0;
    end else begin
      write_valid_q <= step;
      write_last_q  <= block_issued;
      if (step) begin
        write_row_q <= row_q;
        write_chunk_q <= chunk_q;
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

  // words 2c and 2c+1 of the row sit in banks r and r+8
  always_comb begin
    logic [3:0] even_bank;
    logic [3:0] odd_bank;
    vx_pkg::bank_addr_t base;
    even_bank = write_row_q[3:0];
    odd_bank  = write_row_q[3:0] + 4'd8;
    case (write_code_q)
      vx_pkg::CODE_N64: base = vx_pkg::bank_addr_t'({write_row_q[7:4], 3'b000});
      vx_pkg::CODE_N128: base = vx_pkg::bank_addr_t'({write_row_q[7:4], 4'b0000});
      default: base = vx_pkg::bank_addr_t'({write_row_q[7:4], 5'b00000});
    endcase
    write_req = '0;
    write_req.write = 1'b1;
    write_req.enable[even_bank] = write_valid_q;
    write_req.enable[odd_bank] = write_valid_q;
    write_req.addr[even_bank] = base + vx_pkg::bank_addr_t'({write_chunk_q, 1'b0});
    write_req.addr[odd_bank] = base + vx_pkg::bank_addr_t'({write_chunk_q, 1'b1});
    write_req.wdata[even_bank] = line_bits[7:0];
    write_req.wdata[odd_bank] = line_bits[15:8];
  end

  assign block_written = write_valid_q && write_last_q;
  assign write_buffer  = write_buffer_q;

`ifndef SYNTHESIS
  take_only_available :
  assert property (@(posedge clk) disable iff (!rst_n) 7'(take) <= fifo_count)
  else $error("vx_encoder_row: take beyond the bit fifo");

  row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> row_q <= last_row)
  else $error("vx_encoder_row: row %0d beyond the user rows", row_q);
`endif

endmodule
