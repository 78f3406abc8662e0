module vx_encoder_divider #(
    parameter int unsigned DATA_W = 16,
    // bits that each code divides
    parameter logic [DATA_W-1:0] USED_N64 = '1,
    parameter logic [DATA_W-1:0] USED_N128 = '1,
    parameter logic [DATA_W-1:0] USED_N256 = '1
) (
    input  vx_pkg::code_e              code,
    input  logic          [      15:0] state_in,
    input  logic          [DATA_W-1:0] data,
    output logic          [      15:0] state_out
);

  // generator polynomials without the leading term
  localparam logic [15:0] GENERATOR_N64 = 16'h0003;
  localparam logic [15:0] GENERATOR_N128 = 16'h0009;
  localparam logic [15:0] GENERATOR_N256 = 16'h6f63;

  typedef logic [15:0][15:0] state_matrix_t;
  typedef logic [15:0][DATA_W-1:0] data_matrix_t;

  // bit 0 of data is the highest power, so it enters the division first
  function automatic logic [15:0] divide(logic [15:0] state, logic [DATA_W-1:0] bits,
                                         logic [DATA_W-1:0] bits_used, int unsigned degree,
                                         logic [15:0] generator);
    logic [15:0] remainder;
    logic [15:0] degree_mask;
    logic feedback;
    remainder   = state;
    degree_mask = 16'((17'd1 << degree) - 17'd1);
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (bits_used[i]) begin
        feedback  = remainder[degree-1] ^ bits[i];
        remainder = (remainder << 1) & degree_mask;
        if (feedback) begin
          remainder = remainder ^ generator;
        end
      end
    end
    return remainder;
  endfunction

  // The division is linear, so each remainder bit is the parity of a fixed
  // set of state and data bits. The sets are formed from the bitwise division
  // at elaboration, because the chained form gave a path of about fifteen
  // XOR levels from the state.
  function automatic state_matrix_t state_matrix(logic [DATA_W-1:0] bits_used, int unsigned degree,
                                                 logic [15:0] generator);
    state_matrix_t matrix;
    logic [15:0] column;
    for (int unsigned i = 0; i < 16; i++) begin
      column = divide(16'(1) << i, '0, bits_used, degree, generator);
      for (int unsigned j = 0; j < 16; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  function automatic data_matrix_t data_matrix(logic [DATA_W-1:0] bits_used, int unsigned degree,
                                               logic [15:0] generator);
    data_matrix_t matrix;
    logic [15:0] column;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      column = divide('0, DATA_W'(1) << i, bits_used, degree, generator);
      for (int unsigned j = 0; j < 16; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam state_matrix_t STATE_N64 = state_matrix(USED_N64, 6, GENERATOR_N64);
  localparam state_matrix_t STATE_N128 = state_matrix(USED_N128, 7, GENERATOR_N128);
  localparam state_matrix_t STATE_N256 = state_matrix(USED_N256, 16, GENERATOR_N256);
  localparam data_matrix_t DATA_N64 = data_matrix(USED_N64, 6, GENERATOR_N64);
  localparam data_matrix_t DATA_N128 = data_matrix(USED_N128, 7, GENERATOR_N128);
  localparam data_matrix_t DATA_N256 = data_matrix(USED_N256, 16, GENERATOR_N256);

  always_comb begin
    for (int unsigned j = 0; j < 16; j++) begin
      case (code)
        vx_pkg::CODE_N64: state_out[j] = ^(state_in & STATE_N64[j]) ^ ^(data & DATA_N64[j]);
        vx_pkg::CODE_N128: state_out[j] = ^(state_in & STATE_N128[j]) ^ ^(data & DATA_N128[j]);
        default: state_out[j] = ^(state_in & STATE_N256[j]) ^ ^(data & DATA_N256[j]);
      endcase
    end
  end

endmodule
