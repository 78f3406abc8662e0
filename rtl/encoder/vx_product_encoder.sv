module vx_product_encoder #(
    parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     s_enc_tvalid,
    output logic                     s_enc_tready,
    input  logic              [63:0] s_enc_tdata,
    input  logic                     s_enc_tuser,
    input  logic                     s_enc_tlast,
    output logic                     m_enc_tvalid,
    input  logic                     m_enc_tready,
    output logic              [63:0] m_enc_tdata,
    output logic                     m_enc_tuser,
    output logic                     m_enc_tlast,
    input  logic                     desc_valid,
    input  vx_pkg::enc_desc_t        desc,
    output logic                     desc_pop,
    output logic                     block_sent,
    output logic                     framing_error,
    output vx_pkg::tag_t             framing_tag
);

  localparam int unsigned NUM_TRANSPOSE_BUFFERS = 2;

  typedef enum logic [1:0] {
    BUFFER_FREE,
    BUFFER_FILL,
    BUFFER_READY
  } buffer_state_e;

  typedef enum logic [1:0] {
    BACK_IDLE,
    BACK_COLUMN,
    BACK_OUTPUT
  } back_state_e;

  buffer_state_e buffer_state_q[NUM_TRANSPOSE_BUFFERS];
  vx_pkg::enc_desc_t buffer_desc_q[NUM_TRANSPOSE_BUFFERS];
  logic alloc_pointer_q;
  logic row_pointer_q;
  logic back_pointer_q;
  back_state_e back_state_q;

  logic buffer_free;
  logic buffer_free_next;
  logic [15:0] fifo_bits;
  logic [6:0] fifo_count;
  logic [6:0] fifo_count_next;
  logic take_valid;
  logic [4:0] need;
  logic row_active_q;
  logic block_issued;
  logic block_written;
  logic write_buffer;
  vx_pkg::bit_req_t fill_req;
  logic column_start;
  logic column_done;
  logic output_start;
  logic output_done;
  vx_pkg::bit_req_t column_req;
  vx_pkg::bit_req_t output_req;
  vx_pkg::bit_req_t back_req;
  vx_pkg::bit_rsp_t back_rsp;
  vx_pkg::code_e row_code_q;
  vx_pkg::code_e col_code_q;
  vx_pkg::short_t row_short_q;
  vx_pkg::short_t col_short_q;
  vx_pkg::short_t next_row_short;
  logic row_depth_en_q;
  vx_pkg::code_e row_depth_code_q;
  vx_pkg::short_t row_depth_short_q;
  vx_pkg::code_e back_row_code_q;
  vx_pkg::code_e back_col_code_q;
  vx_pkg::short_t back_row_short_q;
  vx_pkg::short_t back_col_short_q;
  logic [vx_pkg::POS_W-1:0] back_stride_q;
  logic [vx_pkg::POS_W-1:0] back_offset_q;
  logic back_depth_en_q;
  vx_pkg::code_e back_depth_code_q;
  vx_pkg::short_t back_depth_short_q;
  logic [vx_pkg::PLANE_STEP_W-1:0] back_stride_planes_q;
  logic [vx_pkg::PLANE_STEP_W-1:0] back_offset_planes_q;

  assign buffer_free = buffer_state_q[alloc_pointer_q] == BUFFER_FREE;

  vx_encoder_input input_stage (
      .clk(clk),
      .rst_n(rst_n),
      .s_enc_tvalid(s_enc_tvalid),
      .s_enc_tready(s_enc_tready),
      .s_enc_tdata(s_enc_tdata),
      .s_enc_tuser(s_enc_tuser),
      .s_enc_tlast(s_enc_tlast),
      .desc_valid(desc_valid),
      .row_code(desc.row_code),
      .row_short(desc.row_short),
      .col_code(desc.col_code),
      .col_short(desc.col_short),
      .depth_en(desc.depth_en),
      .depth_code(desc.depth_code),
      .depth_short(desc.depth_short),
      .tag(desc.tag),
      .desc_pop(desc_pop),
      .buffer_free(buffer_free),
      .buffer_free_next(buffer_free_next),
      .fifo_bits(fifo_bits),
      .fifo_count(fifo_count),
      .fifo_count_next(fifo_count_next),
      .take_valid(take_valid),
      .need(need),
      .framing_error(framing_error),
      .framing_tag(framing_tag)
  );

  vx_encoder_row row_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .active(row_active_q),
      .buffer(row_pointer_q),
      .row_code(row_code_q),
      .row_short(row_short_q),
      .next_row_short(next_row_short),
      .col_code(col_code_q),
      .col_short(col_short_q),
      .depth_en(row_depth_en_q),
      .depth_code(row_depth_code_q),
      .depth_short(row_depth_short_q),
      .fifo_bits(fifo_bits),
      .fifo_count(fifo_count),
      .fifo_count_next(fifo_count_next),
      .take_valid(take_valid),
      .need(need),
      .block_issued(block_issued),
      .block_written(block_written),
      .write_buffer(write_buffer),
      .write_req(fill_req)
  );

  vx_encoder_column column_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .start(column_start),
      .row_code(back_row_code_q),
      .row_short(back_row_short_q),
      .col_code(back_col_code_q),
      .col_short(back_col_short_q),
      .depth_en(back_depth_en_q),
      .depth_code(back_depth_code_q),
      .depth_short(back_depth_short_q),
      .req(column_req),
      .rsp(back_rsp),
      .done(column_done)
  );

  vx_encoder_output output_pass (
      .clk(clk),
      .rst_n(rst_n),
      .start(output_start),
      .row_code(back_row_code_q),
      .row_short(back_row_short_q),
      .col_code(back_col_code_q),
      .col_short(back_col_short_q),
      .depth_en(back_depth_en_q),
      .depth_code(back_depth_code_q),
      .depth_short(back_depth_short_q),
      .stride(back_stride_q),
      .offset(back_offset_q),
      .stride_planes(back_stride_planes_q),
      .offset_planes(back_offset_planes_q),
      .req(output_req),
      .rsp(back_rsp),
      .done(output_done),
      .m_enc_tvalid(m_enc_tvalid),
      .m_enc_tready(m_enc_tready),
      .m_enc_tdata(m_enc_tdata),
      .m_enc_tuser(m_enc_tuser),
      .m_enc_tlast(m_enc_tlast),
      .block_sent(block_sent)
  );

  assign back_req = (back_state_q == BACK_COLUMN) ? column_req : output_req;

  vx_encoder_buffer transpose_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .fill_buffer(write_buffer),
      .fill_req(fill_req),
      .back_buffer(back_pointer_q),
      .back_req(back_req),
      .back_rsp(back_rsp)
  );

  // back end runs the column pass, then the output pass
  // The column pass of a 3D block ends with its depth pass, so the block is
  // sent only once every parity plane is written.
  assign column_start = (back_state_q == BACK_IDLE) &&
      (buffer_state_q[back_pointer_q] == BUFFER_READY);
  assign output_start = (back_state_q == BACK_COLUMN) && column_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_state_q <= BACK_IDLE;
    end else begin
      case (back_state_q)
        BACK_IDLE: begin
          if (column_start) begin
            back_state_q <= BACK_COLUMN;
          end
        end
        BACK_COLUMN: begin
          if (column_done) begin
            back_state_q <= BACK_OUTPUT;
          end
        end
        default: begin
          if (output_done) begin
            back_state_q <= BACK_IDLE;
          end
        end
      endcase
    end
  end

  // buffer ring
  // The row pass reads its buffer's state and codes, and the back end its
  // descriptor, from flops loaded with the next state of the ring. The row
  // pass's take decides the whole input stage within the cycle, and the back
  // buffer pointer would otherwise select the descriptor for the column and
  // output passes within the cycle.
  buffer_state_e buffer_state_next[NUM_TRANSPOSE_BUFFERS];
  vx_pkg::enc_desc_t buffer_desc_next[NUM_TRANSPOSE_BUFFERS];
  logic row_pointer_next;
  logic back_pointer_next;

  always_comb begin
    buffer_state_next = buffer_state_q;
    buffer_desc_next  = buffer_desc_q;
    row_pointer_next  = row_pointer_q;
    back_pointer_next = back_pointer_q;
    if (desc_pop) begin
      buffer_state_next[alloc_pointer_q] = BUFFER_FILL;
      buffer_desc_next[alloc_pointer_q]  = desc;
    end
    if (block_issued) begin
      row_pointer_next = !row_pointer_q;
    end
    if (block_written) begin
      buffer_state_next[write_buffer] = BUFFER_READY;
    end
    if ((back_state_q == BACK_OUTPUT) && output_done) begin
      buffer_state_next[back_pointer_q] = BUFFER_FREE;
      back_pointer_next = !back_pointer_q;
    end
  end

  assign next_row_short = buffer_desc_next[row_pointer_next].row_short;

  // the input stage reads this only in cycles without a start, so a start is
  // left out
  assign buffer_free_next = (buffer_state_q[alloc_pointer_q] == BUFFER_FREE) ||
      ((back_state_q == BACK_OUTPUT) && output_done && (back_pointer_q == alloc_pointer_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_pointer_q <= 1'b0;
      row_pointer_q <= 1'b0;
      back_pointer_q <= 1'b0;
      row_active_q <= 1'b0;
      row_code_q <= vx_pkg::code_e'('0);
      col_code_q <= vx_pkg::code_e'('0);
      row_short_q <= '0;
      col_short_q <= '0;
      row_depth_en_q <= 1'b0;
      row_depth_code_q <= vx_pkg::code_e'('0);
      row_depth_short_q <= '0;
      back_depth_en_q <= 1'b0;
      back_depth_code_q <= vx_pkg::code_e'('0);
      back_depth_short_q <= '0;
      back_stride_planes_q <= '0;
      back_offset_planes_q <= '0;
      back_row_code_q <= vx_pkg::code_e'('0);
      back_col_code_q <= vx_pkg::code_e'('0);
      back_row_short_q <= '0;
      back_col_short_q <= '0;
      back_stride_q <= '0;
      back_offset_q <= '0;
      for (int unsigned b = 0; b < NUM_TRANSPOSE_BUFFERS; b++) begin
        buffer_state_q[b] <= BUFFER_FREE;
        buffer_desc_q[b]  <= '0;
      end
    end else begin
      if (desc_pop) begin
        alloc_pointer_q <= !alloc_pointer_q;
      end
      row_pointer_q <= row_pointer_next;
      back_pointer_q <= back_pointer_next;
      buffer_state_q <= buffer_state_next;
      buffer_desc_q <= buffer_desc_next;
      row_active_q <= buffer_state_next[row_pointer_next] == BUFFER_FILL;
      row_code_q <= buffer_desc_next[row_pointer_next].row_code;
      col_code_q <= buffer_desc_next[row_pointer_next].col_code;
      row_short_q <= next_row_short;
      col_short_q <= buffer_desc_next[row_pointer_next].col_short;
      row_depth_en_q <= buffer_desc_next[row_pointer_next].depth_en;
      row_depth_code_q <= buffer_desc_next[row_pointer_next].depth_code;
      row_depth_short_q <= buffer_desc_next[row_pointer_next].depth_short;
      back_row_code_q <= buffer_desc_next[back_pointer_next].row_code;
      back_col_code_q <= buffer_desc_next[back_pointer_next].col_code;
      back_row_short_q <= buffer_desc_next[back_pointer_next].row_short;
      back_col_short_q <= buffer_desc_next[back_pointer_next].col_short;
      back_stride_q <= buffer_desc_next[back_pointer_next].stride;
      back_offset_q <= buffer_desc_next[back_pointer_next].offset;
      back_depth_en_q <= buffer_desc_next[back_pointer_next].depth_en;
      back_depth_code_q <= buffer_desc_next[back_pointer_next].depth_code;
      back_depth_short_q <= buffer_desc_next[back_pointer_next].depth_short;
      back_stride_planes_q <= buffer_desc_next[back_pointer_next].stride_planes;
      back_offset_planes_q <= buffer_desc_next[back_pointer_next].offset_planes;
    end
  end

`ifndef SYNTHESIS
  supported_configuration :
  assert property (@(posedge clk) CFG.max_n == vx_pkg::MAX_N && CFG.bank_addr_w == vx_pkg::BANK_ADDR_W)
  else $error("vx_product_encoder: configuration outside the built geometry");

  fill_and_back_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|fill_req.enable) && (back_state_q != BACK_IDLE) |-> write_buffer != back_pointer_q)
  else $error("vx_product_encoder: row pass and back end share a buffer");

  allocate_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_pop |-> buffer_state_q[alloc_pointer_q] == BUFFER_FREE)
  else $error("vx_product_encoder: block started in a busy buffer");

  written_buffer_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_written |-> buffer_state_q[write_buffer] == BUFFER_FILL)
  else $error("vx_product_encoder: rows finished in a buffer that was not filling");

  row_flops_follow_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_active_q == (buffer_state_q[row_pointer_q] == BUFFER_FILL)
    && row_code_q == buffer_desc_q[row_pointer_q].row_code
    && col_code_q == buffer_desc_q[row_pointer_q].col_code
    && row_short_q == buffer_desc_q[row_pointer_q].row_short
    && col_short_q == buffer_desc_q[row_pointer_q].col_short
    && row_depth_en_q == buffer_desc_q[row_pointer_q].depth_en
    && row_depth_code_q == buffer_desc_q[row_pointer_q].depth_code
    && row_depth_short_q == buffer_desc_q[row_pointer_q].depth_short)
  else $error("vx_product_encoder: row pass flops differ from the buffer ring");

  back_flops_follow_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    back_row_code_q == buffer_desc_q[back_pointer_q].row_code
    && back_col_code_q == buffer_desc_q[back_pointer_q].col_code
    && back_row_short_q == buffer_desc_q[back_pointer_q].row_short
    && back_col_short_q == buffer_desc_q[back_pointer_q].col_short
    && back_stride_q == buffer_desc_q[back_pointer_q].stride
    && back_offset_q == buffer_desc_q[back_pointer_q].offset
    && back_depth_en_q == buffer_desc_q[back_pointer_q].depth_en
    && back_depth_code_q == buffer_desc_q[back_pointer_q].depth_code
    && back_depth_short_q == buffer_desc_q[back_pointer_q].depth_short
    && back_stride_planes_q == buffer_desc_q[back_pointer_q].stride_planes
    && back_offset_planes_q == buffer_desc_q[back_pointer_q].offset_planes)
  else $error("vx_product_encoder: back end flops differ from the buffer ring");

  // the register block refuses a 3D push of more than 65,536 positions
  three_dimensions_fit :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop && desc.depth_en |-> vx_pkg::line_n(
      desc.row_code, desc.row_short
  ) * vx_pkg::line_n(
      desc.col_code, desc.col_short
  ) * vx_pkg::line_n(
      desc.depth_code, desc.depth_short
  ) <= vx_pkg::BLOCK_POSITIONS)
  else $error("vx_product_encoder: 3D block larger than a transposition buffer");

  two_dimensions_on_one_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_pop && !desc.depth_en |-> desc.stride_planes == '0 && desc.offset_planes == '0)
  else $error("vx_product_encoder: plane interleave on a 2D block");

  output_handshake_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_enc_tvalid && !m_enc_tready |=> m_enc_tvalid)
  else $error("vx_product_encoder: m_enc_tvalid dropped without a transfer");
`endif

endmodule
