module vx_encoder_parity_tail (
    input  vx_pkg::code_e        code,
    input  logic          [15:0] remainder,
    input  logic                 data_parity,
    output logic          [31:0] tail
);

  // bit i of tail is line position n-32+i, and the parity starts at position k
  // with the highest remainder coefficient
  localparam int unsigned DEGREE_N64 = 6;
  localparam int unsigned DEGREE_N128 = 7;
  localparam int unsigned DEGREE_N256 = 16;
  localparam int unsigned FIRST_N64 = 25;
  localparam int unsigned FIRST_N128 = 24;
  localparam int unsigned FIRST_N256 = 15;

  logic extension;

  assign extension = data_parity ^ (^remainder);

  always_comb begin
    tail = '0;
    case (code)
      vx_pkg::CODE_N64: begin
        for (int unsigned i = 0; i < DEGREE_N64; i++) begin
          tail[FIRST_N64+i] = remainder[DEGREE_N64-1-i];
        end
      end
      vx_pkg::CODE_N128: begin
        for (int unsigned i = 0; i < DEGREE_N128; i++) begin
          tail[FIRST_N128+i] = remainder[DEGREE_N128-1-i];
        end
      end
      default: begin
        for (int unsigned i = 0; i < DEGREE_N256; i++) begin
          tail[FIRST_N256+i] = remainder[DEGREE_N256-1-i];
        end
      end
    endcase
    tail[31] = extension;
  end

endmodule
