module vx_array_region_banks (
    // the plane reaches the banks only through the start of the region
    /* verilator lint_off UNUSEDSIGNAL */
    input  vx_pkg::region_t                                   region,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [vx_pkg::NUM_ENGINES-1:0]      lines,
    input  logic               [ vx_pkg::FLAT_ROW_W-5:0]      row_block,
    input  logic                                              half_block,
    // the rotation takes the first bank in steps of two banks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [                    3:0]      first_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [  vx_pkg::NUM_BANKS-1:0][3:0] bank_index,
    input  logic               [  vx_pkg::NUM_BANKS-1:0][2:0] bank_plane,
    input  logic               [                    5:0]      row_words,
    input  vx_pkg::bank_addr_t [                   15:0]      row_base,
    input  vx_pkg::bank_addr_t [                    7:0]      block_base,
    input  logic               [                    4:0]      row_half_group,
    input  logic               [                    4:0]      column_half_group,
    input  vx_pkg::bank_addr_t [                    7:0][1:0] depth_offset,
    output logic               [  vx_pkg::NUM_BANKS-1:0]      bank_enable,
    output vx_pkg::bank_addr_t [  vx_pkg::NUM_BANKS-1:0]      bank_addr,
    output logic               [                    2:0]      rotation
);

  import vx_pkg::*;

  localparam int unsigned ROW_BLOCK_W = FLAT_ROW_W - 4;

  // The words ahead of the row block come from per-block registers of the
  // row shape, sixteen blocks at a time and then single blocks.
  bank_addr_t base;

  assign base = row_base[row_block[3:0]] + block_base[row_block[ROW_BLOCK_W-1:4]];

  assign rotation = first_bank[3:1];

  // Half-empty last groups leave eight banks unrequested, because the words
  // past the block alias live words.
  logic row_half;
  logic column_half;

  assign row_half    = region.group == row_half_group;
  assign column_half = region.group == column_half_group;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [3:0] index;
    bank_addr_t word;
    bank_addr_t offset;

    assign index = bank_index[b];

    always_comb begin
      if (region.depth) begin
        word = BANK_ADDR_W'(region.step);
        offset = depth_offset[bank_plane[b]][region.group[2]];
        bank_enable[b] = 1'b1;
      end else if (region.column) begin
        word = BANK_ADDR_W'({region.group, index[3]});
        offset = '0;
        bank_enable[b] = !(column_half && index[3]);
      end else begin
        // rows 8 to 15 of a region on an odd plane lie in the next row block
        word = BANK_ADDR_W'(region.step);
        offset = half_block && index[3] ? BANK_ADDR_W'(row_words) : '0;
        bank_enable[b] = lines[index] && !(row_half && index[3]);
      end
    end

    // the word and offset are summed while the row base is read
    assign bank_addr[b] = base + (word + offset);
  end

endmodule
