module vx_array_region_map (
    /* verilator lint_off UNUSEDSIGNAL */
    input  vx_pkg::region_t                            region,
    /* verilator lint_on UNUSEDSIGNAL */
    input  vx_pkg::code_e                              row_code,
    input  vx_pkg::short_t                             row_short,
    input  logic               [                  4:0] row_half_group,
    input  logic               [                  4:0] column_half_group,
    output logic               [vx_pkg::NUM_BANKS-1:0] bank_enable,
    output vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr
);

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCK_W = 4;
  localparam int unsigned WORD_W = 5;

  logic [ROW_BLOCK_W-1:0] row_block;
  bank_addr_t base;
  logic half_group;

  // a column region covers rows 8s to 8s+7, which lie in row block s/2
  assign row_block = region.column ? ROW_BLOCK_W'(region.step >> 1) : ROW_BLOCK_W'(region.group);

  vx_array_row_base row_base (
      .row_code(row_code),
      .row_short(row_short),
      .row_block(row_block),
      .base(base)
  );

  // Rows (row regions) or columns (column regions) past the block are left
  // unrequested in the last group, because their words alias live words.
  assign half_group = region.group == (region.column ? column_half_group : row_half_group);

  // the two halves of the banks hold words 2g and 2g+1 of a column region
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [WORD_W-1:0] word;
    logic odd_word;

    assign odd_word = (b >= NUM_BANKS / 2) ^ region.step[0];
    assign word = region.column ? {region.group[3:0], odd_word} : region.step;
    assign bank_addr[b] = base + BANK_ADDR_W'(word);
    assign bank_enable[b] = !half_group || ((b >= NUM_BANKS / 2) == region.step[0]);
  end

endmodule
