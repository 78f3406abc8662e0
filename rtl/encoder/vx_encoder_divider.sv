module vx_encoder_divider #(
    parameter int unsigned DATA_W = 16,
    // bits that each code divides, on top of data_valid
    parameter logic [DATA_W-1:0] USED_N64 = '1,
    parameter logic [DATA_W-1:0] USED_N128 = '1,
    parameter logic [DATA_W-1:0] USED_N256 = '1
) (
    input  vx_pkg::code_e              code,
    input  logic          [      15:0] state_in,
    input  logic          [DATA_W-1:0] data,
    input  logic          [DATA_W-1:0] data_valid,
    output logic          [      15:0] state_out
);

  // generator polynomials without the leading term
  localparam logic [15:0] GENERATOR_N64 = 16'h0003;
  localparam logic [15:0] GENERATOR_N128 = 16'h0009;
  localparam logic [15:0] GENERATOR_N256 = 16'h6f63;

  // bit 0 of data is the highest power, so it enters the division first
  function automatic logic [15:0] divide(logic [15:0] state, logic [DATA_W-1:0] bits,
                                         logic [DATA_W-1:0] bits_valid, int unsigned degree,
                                         logic [15:0] generator);
    logic [15:0] remainder;
    logic [15:0] degree_mask;
    logic feedback;
    remainder   = state;
    degree_mask = 16'((17'd1 << degree) - 17'd1);
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (bits_valid[i]) begin
        feedback  = remainder[degree-1] ^ bits[i];
        remainder = (remainder << 1) & degree_mask;
        if (feedback) begin
          remainder = remainder ^ generator;
        end
      end
    end
    return remainder;
  endfunction

  always_comb begin
    case (code)
      vx_pkg::CODE_N64: state_out = divide(state_in, data, data_valid & USED_N64, 6, GENERATOR_N64);
      vx_pkg::CODE_N128:
      state_out = divide(state_in, data, data_valid & USED_N128, 7, GENERATOR_N128);
      default: state_out = divide(state_in, data, data_valid & USED_N256, 16, GENERATOR_N256);
    endcase
  end

endmodule
