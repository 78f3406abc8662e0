module vx_array_half_group (
    input  vx_pkg::code_e        code,
    input  vx_pkg::short_t       shortening,
    output logic           [4:0] group
);

  import vx_pkg::*;

  // Lines that are an odd multiple of 8 leave the last group with eight of
  // them. An even shortening has no such group and gives 31, which no 4-bit
  // group index matches.
  assign group = shortening[0] ? 5'(line_words(code, shortening) >> 1) : 5'd31;

endmodule
