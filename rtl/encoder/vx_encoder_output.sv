module vx_encoder_output (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  vx_pkg::code_e           row_code,
    input  vx_pkg::short_t          row_short,
    input  vx_pkg::code_e           col_code,
    input  vx_pkg::short_t          col_short,
    input  logic                    depth_en,
    input  vx_pkg::code_e           depth_code,
    input  vx_pkg::short_t          depth_short,
    input  logic             [ 7:0] stride,
    input  logic             [ 7:0] offset,
    input  logic             [ 2:0] stride_planes,
    input  logic             [ 2:0] offset_planes,
    output vx_pkg::bit_req_t        req,
    input  vx_pkg::bit_rsp_t        rsp,
    output logic                    done,
    output logic                    m_enc_tvalid,
    input  logic                    m_enc_tready,
    output logic             [63:0] m_enc_tdata,
    output logic                    m_enc_tuser,
    output logic                    m_enc_tlast,
    output logic                    block_sent
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CHUNK_INDEX_W = 4;

  typedef struct packed {
    logic [63:0] data;
    logic user;
    logic last;
  } beat_t;

  localparam int unsigned FLAT_W = vx_pkg::FLAT_ROW_W;

  logic active_q;
  logic [FLAT_W-1:0] line_q;
  logic [vx_pkg::POS_W-1:0] row_q;
  vx_pkg::plane_t plane_q;
  logic [FLAT_W-1:0] flat_row_q;
  vx_pkg::bank_addr_t row_base_q;
  logic [CHUNK_INDEX_W-1:0] chunk_q;
  logic [5:0] line_words_q;
  logic [CHUNK_INDEX_W-1:0] last_chunk_q;
  logic [FLAT_W-1:0] last_line_q;
  logic [vx_pkg::POS_W:0] col_n_q;
  logic [vx_pkg::POS_W-1:0] stride_q;
  logic [vx_pkg::PLANE_W:0] planes_q;
  logic [2:0] stride_planes_q;
  logic [FLAT_W:0] flat_rows_q;
  logic [FLAT_W-1:0] flat_stride_q;
  logic odd_units_q;

  logic read_valid_q;
  logic [3:0] read_row_q;
  logic [1:0] read_words_q;
  logic [1:0] read_slot_q;
  logic read_first_q;
  logic read_last_q;
  logic [47:0] assembly_q;
  logic assembly_user_q;

  logic [5:0] line_words;
  logic [vx_pkg::POS_W-1:0] row_mask;
  logic [vx_pkg::POS_W-1:0] first_row;
  logic [vx_pkg::PLANE_W:0] planes;
  logic [2:0] first_plane;
  logic [2:0] plane_stride;
  logic [5:0] setup_words_q;
  logic [FLAT_W-1:0] setup_flat_row_q;
  vx_pkg::bank_addr_t setup_base_q;
  logic [vx_pkg::POS_W:0] row_sum;
  logic [vx_pkg::POS_W-1:0] next_row;
  logic [vx_pkg::PLANE_W:0] plane_sum;
  vx_pkg::plane_t next_plane;
  logic [FLAT_W:0] flat_sum;
  logic [FLAT_W-1:0] next_flat_row;
  logic [3:0] rotation;
  logic [1:0] chunk_words;
  logic push;
  logic issue;
  logic block_end;
  logic [15:0] read_bits;
  beat_t push_beat;
  beat_t out_beat;
  logic fifo_ready;
  logic [LEVEL_W-1:0] fifo_level;

  // geometry of the block
  // Every beat is four chunk reads. The chunks of the last beat of a line
  // that lie past n_r' read nothing and give zeros, so that each line starts
  // on a new beat and keeps the rate of four cycles a beat.
  always_comb begin
    line_words = 6'(vx_pkg::line_words(row_code, row_short));
    case (col_code)
      vx_pkg::CODE_N64: row_mask = vx_pkg::POS_W'(63);
      vx_pkg::CODE_N128: row_mask = vx_pkg::POS_W'(127);
      default: row_mask = vx_pkg::POS_W'(255);
    endcase
    first_row = offset & row_mask;
    planes = depth_en ? (vx_pkg::PLANE_W + 1)'(vx_pkg::line_n(depth_code, depth_short)) : 1;
    first_plane = depth_en ? offset_planes : '0;
    plane_stride = depth_en ? stride_planes : '0;
  end

  // The first flat row and its base are multiplied out in the idle cycles,
  // because the descriptor comes through the ring mux. It is steady for the
  // whole column pass, which takes more than two cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_words_q <= '0;
      setup_flat_row_q <= '0;
      setup_base_q <= '0;
    end else if (!active_q) begin
      setup_words_q <= line_words;
      setup_flat_row_q <= FLAT_W'(first_plane) * FLAT_W'(vx_pkg::line_n(
          col_code, col_short
      )) + FLAT_W'(first_row);
      setup_base_q <= vx_pkg::bank_addr_t'(setup_flat_row_q >> 4) *
          vx_pkg::bank_addr_t'(setup_words_q);
    end
  end

  // the rest of the geometry is registered in the idle cycles the same way
  logic           [vx_pkg::POS_W-1:0] setup_first_row_q;
  logic           [vx_pkg::POS_W-1:0] setup_stride_q;
  logic           [       FLAT_W-1:0] setup_last_line_q;
  logic           [  vx_pkg::POS_W:0] setup_col_n_q;
  vx_pkg::plane_t                     setup_first_plane_q;
  logic           [vx_pkg::PLANE_W:0] setup_planes_q;
  logic           [              2:0] setup_stride_planes_q;
  logic           [         FLAT_W:0] setup_flat_rows_q;
  logic           [       FLAT_W-1:0] setup_flat_stride_q;
  logic                               setup_odd_units_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_first_row_q <= '0;
      setup_stride_q <= '0;
      setup_last_line_q <= '0;
      setup_col_n_q <= '0;
      setup_first_plane_q <= '0;
      setup_planes_q <= '0;
      setup_stride_planes_q <= '0;
      setup_flat_rows_q <= '0;
      setup_flat_stride_q <= '0;
      setup_odd_units_q <= 1'b0;
    end else if (!active_q) begin
      setup_first_row_q <= first_row;
      setup_stride_q <= stride & row_mask;
      setup_col_n_q <= (vx_pkg::POS_W + 1)'(vx_pkg::line_n(col_code, col_short));
      setup_first_plane_q <= vx_pkg::plane_t'(first_plane);
      setup_planes_q <= planes;
      setup_stride_planes_q <= plane_stride;
      setup_flat_rows_q <= (FLAT_W + 1)'(planes) * (FLAT_W + 1)'(setup_col_n_q);
      setup_last_line_q <= FLAT_W'(setup_flat_rows_q - 1'b1);
      setup_flat_stride_q <= FLAT_W'(plane_stride) * FLAT_W'(setup_col_n_q) +
          FLAT_W'(setup_stride_q);
      setup_odd_units_q <= col_short[0];
    end
  end

  // a beat is four reads, so its fifo entry is reserved before its first read
  assign push = read_valid_q && (read_slot_q == 2'd3);
  assign issue = active_q && ((chunk_q[1:0] != 2'd0) || (32'(fifo_level) + 32'(push) < FIFO_DEPTH));
  assign block_end = issue && (chunk_q == last_chunk_q) && (line_q == last_line_q);

  // line i is flat row (offset + stride i) mod n_d' n_c'
  // The stride and offset are masked to the parent n_c as before, which
  // leaves queued values below n_c' as they are, so one subtract wraps a row.
  // A 3D block also steps its plane by the plane stride and the carry from
  // the row, and one subtract wraps the plane. The flat row is stepped by the
  // whole stride beside them, because it gives the row base.
  assign row_sum = {1'b0, row_q} + {1'b0, stride_q};
  assign next_row = (row_sum >= col_n_q) ? vx_pkg::POS_W'(row_sum - col_n_q) : row_sum[vx_pkg::POS_W-1:0];
  assign plane_sum = {1'b0, plane_q} + (vx_pkg::PLANE_W + 1)'(stride_planes_q) +
      (vx_pkg::PLANE_W + 1)'(row_sum >= col_n_q);
  assign next_plane = (plane_sum >= planes_q) ? vx_pkg::PLANE_W'(plane_sum - planes_q) :
      vx_pkg::PLANE_W'(plane_sum);
  assign flat_sum = {1'b0, flat_row_q} + {1'b0, flat_stride_q};
  assign next_flat_row = (flat_sum >= flat_rows_q) ? FLAT_W'(flat_sum - flat_rows_q) :
      flat_sum[FLAT_W-1:0];

  // plane rotation of the bank, 2z or 2 (z div 2) when n_c'/8 is odd
  assign rotation = odd_units_q ? {plane_q[3:1], 1'b0} : {plane_q[2:0], 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      line_q <= '0;
      row_q <= '0;
      plane_q <= '0;
      flat_row_q <= '0;
      row_base_q <= '0;
      chunk_q <= '0;
      line_words_q <= '0;
      last_chunk_q <= '0;
      last_line_q <= '0;
      col_n_q <= '0;
      stride_q <= '0;
      planes_q <= '0;
      stride_planes_q <= '0;
      flat_rows_q <= '0;
      flat_stride_q <= '0;
      odd_units_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      line_q <= '0;
      chunk_q <= '0;
      line_words_q <= setup_words_q;
      last_chunk_q <= CHUNK_INDEX_W'({(setup_words_q + 6'd7) >> 3, 2'b00} - 8'd1);
      last_line_q <= setup_last_line_q;
      col_n_q <= setup_col_n_q;
      stride_q <= setup_stride_q;
      planes_q <= setup_planes_q;
      stride_planes_q <= setup_stride_planes_q;
      flat_rows_q <= setup_flat_rows_q;
      flat_stride_q <= setup_flat_stride_q;
      odd_units_q <= setup_odd_units_q;
      row_q <= setup_first_row_q;
      plane_q <= setup_first_plane_q;
      flat_row_q <= setup_flat_row_q;
      row_base_q <= setup_base_q;
    end else if (issue) begin
      if (chunk_q == last_chunk_q) begin
        chunk_q <= '0;
        line_q <= line_q + 1'b1;
        row_q <= next_row;
        plane_q <= next_plane;
        flat_row_q <= next_flat_row;
        row_base_q <= vx_pkg::bank_addr_t'(next_flat_row >> 4) * vx_pkg::bank_addr_t'(line_words_q);
        if (line_q == last_line_q) begin
          active_q <= 1'b0;
        end
      end else begin
        chunk_q <= chunk_q + 1'b1;
      end
    end
  end

  // words 2c and 2c+1 of the row sit in banks R and R+8, turned by the plane
  // rotation
  // Words at or past n_r'/8 are never requested, because their addresses
  // belong to the next row group.
  always_comb begin
    logic [3:0] even_bank;
    logic [3:0] odd_bank;
    even_bank = flat_row_q[3:0] + rotation;
    odd_bank = even_bank + 4'd8;
    chunk_words[0] = 6'({chunk_q, 1'b0}) < line_words_q;
    chunk_words[1] = 6'({chunk_q, 1'b1}) < line_words_q;
    req = '0;
    req.enable[even_bank] = issue && chunk_words[0];
    req.enable[odd_bank] = issue && chunk_words[1];
    req.addr[even_bank] = row_base_q + vx_pkg::bank_addr_t'({chunk_q, 1'b0});
    req.addr[odd_bank] = row_base_q + vx_pkg::bank_addr_t'({chunk_q, 1'b1});
  end

  // beat assembly
  assign read_bits = {
    rsp.rdata[read_row_q+4'd8] & {8{read_words_q[1]}}, rsp.rdata[read_row_q] & {8{read_words_q[0]}}
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_row_q <= '0;
      read_words_q <= '0;
      read_slot_q <= '0;
      read_first_q <= 1'b0;
      read_last_q <= 1'b0;
      assembly_q <= '0;
      assembly_user_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
      read_last_q  <= block_end;
      if (issue) begin
        read_row_q   <= flat_row_q[3:0] + rotation;
        read_words_q <= chunk_words;
        read_slot_q  <= chunk_q[1:0];
        read_first_q <= (line_q == '0) && (chunk_q == '0);
      end
      if (read_valid_q) begin
        case (read_slot_q)
          2'd0: begin
            assembly_q[15:0] <= read_bits;
            assembly_user_q  <= read_first_q;
          end
          2'd1: assembly_q[31:16] <= read_bits;
          2'd2: assembly_q[47:32] <= read_bits;
          default: ;
        endcase
      end
    end
  end

  assign done = read_valid_q && read_last_q;

  assign push_beat.data = {read_bits, assembly_q};
  assign push_beat.user = assembly_user_q;
  assign push_beat.last = read_last_q;

  vx_sync_fifo #(
      .T(beat_t),
      .DEPTH(FIFO_DEPTH)
  ) beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(fifo_ready),
      .in_data(push_beat),
      .out_valid(m_enc_tvalid),
      .out_ready(m_enc_tready),
      .out_data(out_beat),
      .level(fifo_level)
  );

  // The fifo storage has no reset, so the flags are held low without a beat
  // to keep them known from the first cycle of reset.
  assign m_enc_tdata = out_beat.data;
  assign m_enc_tuser = m_enc_tvalid && out_beat.user;
  assign m_enc_tlast = m_enc_tvalid && out_beat.last;
  assign block_sent  = m_enc_tvalid && m_enc_tready && out_beat.last;

`ifndef SYNTHESIS
  reserved_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready)
  else $error("vx_encoder_output: beat pushed into a full fifo");

  rows_within_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q |-> 9'(row_q) < col_n_q && 9'(stride_q) < col_n_q && 7'(plane_q) < planes_q
    && 32'(flat_row_q) == 32'(plane_q) * 32'(col_n_q) + 32'(row_q)
    && row_base_q == vx_pkg::bank_addr_t'(32'(flat_row_q >> 4) * 32'(line_words_q))
    && (plane_q == '0 || rotation == vx_pkg::plane_rotation(
      plane_q, col_code, col_short
  )))
  else
    $error(
        "vx_encoder_output: plane %0d row %0d or stride %0d outside the block",
        plane_q,
        row_q,
        stride_q
    );

  // the plane stride and carry never pass n_d' twice
  one_plane_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q |-> 32'(plane_sum) < 2 * 32'(planes_q) && 32'(flat_sum) < 2 * 32'(flat_rows_q))
  else $error("vx_encoder_output: plane step %0d beyond one wrap", plane_sum);

  first_row_set_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> 32'(setup_flat_row_q) == 32'(first_plane) * vx_pkg::line_n(
      col_code, col_short
  ) + 32'(first_row) &&
      setup_base_q == vx_pkg::bank_addr_t'(32'(setup_flat_row_q >> 4) * 32'(line_words)))
  else $error("vx_encoder_output: started before the first row base was formed");

  geometry_set_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> setup_words_q == line_words && setup_first_row_q == first_row
    && setup_stride_q == (stride & row_mask)
    && 32'(setup_col_n_q) == vx_pkg::line_n(
      col_code, col_short
  ) && setup_planes_q == planes && 32'(setup_flat_rows_q) == 32'(planes) * vx_pkg::line_n(
      col_code, col_short
  ) && 32'(setup_flat_stride_q) == 32'(plane_stride) * vx_pkg::line_n(
      col_code, col_short
  ) + 32'(stride & row_mask) && setup_first_plane_q == vx_pkg::plane_t'(first_plane))
  else $error("vx_encoder_output: started before the block geometry was registered");

  queued_interleave_reduced :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && (col_short != '0) |-> 32'(stride) < vx_pkg::line_n(
      col_code, col_short
  ) && 32'(offset) < vx_pkg::line_n(
      col_code, col_short
  ))
  else $error("vx_encoder_output: stride %0d or offset %0d not below n_c'", stride, offset);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active_q)
  else $error("vx_encoder_output: start while busy");

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_enc_tvalid && !m_enc_tready |=> m_enc_tvalid && $stable(
      {m_enc_tdata, m_enc_tuser, m_enc_tlast}
  ))
  else $error("vx_encoder_output: output beat withdrawn or changed while stalled");
`endif

endmodule
