module vx_array_beat_formal (
    input vx_pkg::flat_row_t       first_row,
    input vx_pkg::plane_t          first_plane,
    input logic              [3:0] first_beat,
    input vx_pkg::flat_row_t       second_row,
    input vx_pkg::plane_t          second_plane,
    input logic              [3:0] second_beat,
    input vx_pkg::code_e           row_code,
    input vx_pkg::short_t          row_short,
    input vx_pkg::code_e           col_code,
    input vx_pkg::short_t          col_short,
    input logic                    depth_en,
    input vx_pkg::code_e           depth_code,
    input vx_pkg::short_t          depth_short
);

  import vx_pkg::*;

  // block shape
  logic [5:0] n_r_words;
  logic [5:0] n_c_words;
  logic [8:0] n_c_rows;
  logic [8:0] n_d_planes;
  logic [31:0] block_size;
  logic shape_valid;

  assign n_r_words = 6'(code_n(row_code) / LANES) - 6'(row_short);
  assign n_c_words = 6'(code_n(col_code) / LANES) - 6'(col_short);
  assign n_c_rows = 9'(n_c_words) << 3;
  assign n_d_planes = depth_en ? 9'(code_n(depth_code) - 8 * depth_short) : 9'd1;
  assign block_size = 32'(n_r_words) * 32'(n_c_words) * 32'(n_d_planes) * 32'd64;
  assign shape_valid = row_code != CODE_RESERVED && col_code != CODE_RESERVED
      && 32'(row_short) <= short_max(
      row_code
  ) && 32'(col_short) <= short_max(
      col_code
  ) && (!depth_en || (depth_code != CODE_RESERVED && 32'(depth_short) <= short_max(
      depth_code
  ) && block_size <= 32'd65536));

  // a request names a flat row of its plane and a beat of the row
  function automatic logic request_valid(flat_row_t row, plane_t plane, logic [3:0] beat);
    logic [15:0] plane_start;
    plane_start = 16'(plane) * 16'(n_c_rows);
    return 9'(plane) < n_d_planes && 16'(row) >= plane_start
        && 16'(row) < plane_start + 16'(n_c_rows) && 6'({beat, 1'b0}) < n_r_words;
  endfunction

  logic [1:0][NUM_BANKS-1:0] enable;
  bank_addr_t [1:0][NUM_BANKS-1:0] addr;
  logic [1:0] single;
  logic [1:0][3:0] first_bank;
  flat_row_t [1:0] row;
  plane_t [1:0] plane;
  logic [1:0][3:0] beat;

  assign row   = {second_row, first_row};
  assign plane = {second_plane, first_plane};
  assign beat  = {second_beat, first_beat};

  for (genvar q = 0; q < 2; q++) begin : g_request
    logic [3:0] psi;
    logic [5:0] word;
    logic [3:0] even_bank;
    logic [3:0] odd_bank;
    bank_addr_t even_addr;
    logic odd_inside;

    vx_array_beat_map map (
        .valid(1'b1),
        .row(row[q]),
        .plane(plane[q]),
        .beat(beat[q]),
        .row_code(row_code),
        .row_short(row_short),
        .col_code(col_code),
        .col_short(col_short),
        .bank_enable(enable[q]),
        .bank_addr(addr[q]),
        .single_word(single[q]),
        .first_bank(first_bank[q])
    );

    // reference map of words 2b and 2b+1 of the row
    assign psi = n_c_words[0] ? 4'(2 * (plane[q] / 2)) : 4'(2 * plane[q]);
    assign word = 6'({beat[q], 1'b0});
    assign even_bank = 4'(12'(row[q]) + 12'(8 * word) + 12'(psi));
    assign odd_bank = even_bank ^ 4'd8;
    assign even_addr = 9'(12'(row[q] / 16) * 12'(n_r_words) + 12'(word));
    assign odd_inside = word + 6'd1 < n_r_words;

    always_comb begin
      if (shape_valid && request_valid(row[q], plane[q], beat[q])) begin
        assert (first_bank[q] == even_bank);
        assert (single[q] == !odd_inside);
        assert (enable[q][even_bank]);
        assert (addr[q][even_bank] == even_addr);
        assert (enable[q][odd_bank] == odd_inside);
        if (odd_inside) begin
          assert (addr[q][odd_bank] == even_addr + 9'd1);
        end
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (b != 32'(even_bank) && b != 32'(odd_bank)) begin
            assert (!enable[q][b]);
          end
        end
      end
    end
  end

  always_comb begin
    assume (shape_valid);
    assume (depth_en || first_plane == '0 && second_plane == '0);
    assume (request_valid(first_row, first_plane, first_beat));
    assume (request_valid(second_row, second_plane, second_beat));
    assume (first_row != second_row || first_beat != second_beat);
  end

  // two beats never share a bank word, so the map is one to one
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (enable[0][b] && enable[1][b]) begin
        assert (addr[0][b] != addr[1][b]);
      end
    end
  end

endmodule
