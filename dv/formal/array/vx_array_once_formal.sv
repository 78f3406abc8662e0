module vx_array_once_formal (
    input vx_pkg::region_t first,
    input vx_pkg::region_t second,
    input vx_pkg::code_e   row_code,
    input vx_pkg::code_e   col_code
);

  import vx_pkg::*;

  bank_addr_t [NUM_BANKS-1:0] first_addr;
  bank_addr_t [NUM_BANKS-1:0] second_addr;

  vx_array_region_map first_map (
      .region(first),
      .row_code(row_code),
      .bank_addr(first_addr)
  );

  vx_array_region_map second_map (
      .region(second),
      .row_code(row_code),
      .bank_addr(second_addr)
  );

  function automatic logic region_valid(region_t region, code_e rows, code_e cols);
    int unsigned n_r;
    int unsigned n_c;
    n_r = code_n(rows);
    n_c = code_n(cols);
    if (region.column) begin
      return 32'(region.group) < n_r / 16 && 32'(region.step) < n_c / 8;
    end
    return 32'(region.group) < n_c / 16 && 32'(region.step) < n_r / 8;
  endfunction

  always_comb begin
    assume (row_code != CODE_RESERVED);
    assume (col_code != CODE_RESERVED);
    assume (region_valid(first, row_code, col_code));
    assume (region_valid(second, row_code, col_code));
    assume (first.column == second.column);
    assume (first != second);
  end

  // two regions of one half-iteration never share a bank word
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      assert (first_addr[b] != second_addr[b]);
    end
  end

endmodule
