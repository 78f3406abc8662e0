module vx_array_once_formal (
    input vx_pkg::region_t first,
    input vx_pkg::region_t second,
    input vx_pkg::code_e   row_code,
    input vx_pkg::short_t  row_short,
    input vx_pkg::code_e   col_code,
    input vx_pkg::short_t  col_short
);

  import vx_pkg::*;

  logic [NUM_BANKS-1:0] first_enable;
  logic [NUM_BANKS-1:0] second_enable;
  bank_addr_t [NUM_BANKS-1:0] first_addr;
  bank_addr_t [NUM_BANKS-1:0] second_addr;

  logic [4:0] row_half_group;
  logic [4:0] column_half_group;

  vx_array_half_group row_half (
      .code(col_code),
      .shortening(col_short),
      .group(row_half_group)
  );

  vx_array_half_group column_half (
      .code(row_code),
      .shortening(row_short),
      .group(column_half_group)
  );

  vx_array_region_map first_map (
      .region(first),
      .row_code(row_code),
      .row_short(row_short),
      .row_half_group(row_half_group),
      .column_half_group(column_half_group),
      .bank_enable(first_enable),
      .bank_addr(first_addr)
  );

  vx_array_region_map second_map (
      .region(second),
      .row_code(row_code),
      .row_short(row_short),
      .row_half_group(row_half_group),
      .column_half_group(column_half_group),
      .bank_enable(second_enable),
      .bank_addr(second_addr)
  );

  function automatic logic region_valid(region_t region, code_e rows, short_t rows_short,
                                        code_e cols, short_t cols_short);
    int unsigned n_r;
    int unsigned n_c;
    n_r = line_n(rows, rows_short);
    n_c = line_n(cols, cols_short);
    if (region.column) begin
      return 32'(region.group) < (n_r + 15) / 16 && 32'(region.step) < n_c / 8;
    end
    return 32'(region.group) < (n_c + 15) / 16 && 32'(region.step) < n_r / 8;
  endfunction

  always_comb begin
    assume (row_code != CODE_RESERVED);
    assume (col_code != CODE_RESERVED);
    assume (32'(row_short) <= short_max(row_code));
    assume (32'(col_short) <= short_max(col_code));
    assume (region_valid(first, row_code, row_short, col_code, col_short));
    assume (region_valid(second, row_code, row_short, col_code, col_short));
    assume (first.column == second.column);
    assume (first != second);
  end

  // two regions of one half-iteration never share a bank word
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (first_enable[b] && second_enable[b]) begin
        assert (first_addr[b] != second_addr[b]);
      end
    end
  end

endmodule
