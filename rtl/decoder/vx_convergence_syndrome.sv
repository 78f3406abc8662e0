module vx_convergence_syndrome
  import vx_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          accumulate,
    input  code_e                         cross_code,
    input  logic        [            3:0] last_group,
    input  logic                          last_half,
    input  logic                          write_valid,
    // the dimension and the extrinsics of a write are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  region_t                       write_region,
    input  engine_out_t [NUM_ENGINES-1:0] write_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          busy,
    output logic        [      MAX_N-1:0] line_valid
);

  localparam int unsigned GF_W = 8;
  localparam int unsigned NUM_FIELDS = 3;
  localparam int unsigned TABLE_ENTRIES = 4;
  localparam int unsigned NUM_STEPS = MAX_N / LANES;
  localparam int unsigned STEP_W = $clog2(NUM_STEPS);

  typedef logic [GF_W-1:0] element_t;
  typedef element_t [TABLE_ENTRIES-1:0][NUM_ENGINES-1:0] power_table_t;
  typedef element_t [TABLE_ENTRIES-1:0][GF_W-1:0] shift_table_t;

  // powers alpha^(step * i) of every field
  function automatic power_table_t build_powers(int unsigned step);
    power_table_t table_out;
    int unsigned  m;
    table_out = '0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      m = code_m(code_e'(f));
      for (int unsigned i = 0; i < NUM_ENGINES; i++) begin
        table_out[f][i] = gf_alpha_pow(step * i, m);
      end
    end
    return table_out;
  endfunction

  // columns of the multiplication by alpha^shift
  function automatic shift_table_t build_shift(int unsigned shift);
    shift_table_t table_out;
    int unsigned  m;
    table_out = '0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      m = code_m(code_e'(f));
      for (int unsigned b = 0; b < m; b++) begin
        table_out[f][b] = gf_mul(element_t'(1 << b), gf_alpha_pow(shift, m), m);
      end
    end
    return table_out;
  endfunction

  localparam power_table_t POWER_S1 = build_powers(1);
  localparam power_table_t POWER_S3 = build_powers(3);
  localparam shift_table_t SHIFT_S1 = build_shift(NUM_ENGINES);
  localparam shift_table_t SHIFT_S3 = build_shift(3 * NUM_ENGINES);

  function automatic element_t shift_element(element_t value, element_t [GF_W-1:0] columns);
    element_t result;
    result = '0;
    for (int b = 0; b < GF_W; b++) begin
      if (value[b]) begin
        result = result ^ columns[b];
      end
    end
    return result;
  endfunction

  // the reserved code selects an empty table entry
  logic [1:0] field;
  assign field = cross_code;

  // write capture
  // The write valids run whatever accumulate says, so busy and the settle
  // step of the controller keep their cycles. Only the data path and the
  // accumulators are held.
  logic                              capture_valid;
  logic                              capture_accumulate;
  logic [     STEP_W-1:0]            capture_step;
  logic                              capture_last;
  logic                              capture_half;
  logic [NUM_ENGINES-1:0][LANES-1:0] capture_bits;
  logic                              write_last;
  logic                              write_half;

  assign write_last = write_region.group == 5'(last_group);
  assign write_half = write_last && last_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid      <= 1'b0;
      capture_accumulate <= 1'b0;
    end else begin
      capture_valid      <= write_valid;
      capture_accumulate <= write_valid && accumulate;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && accumulate) begin
      capture_step <= write_region.step;
      capture_last <= write_last;
      capture_half <= write_half;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (write_half && e >= LANES) begin
          capture_bits[e] <= '0;
        end else begin
          capture_bits[e] <= write_data[e].decision;
        end
      end
    end
  end

  // contributions of sixteen crossing positions to each of eight lines
  // Engine e holds position 16g+e of the crossing lines, which Horner's rule
  // weights with alpha^(15-e). The extension position is left out of the
  // syndromes and kept in the parity.
  // A half-empty last group is weighted like a full one, which scales S1 and
  // S3 by alpha^9 and alpha^27 instead of alpha and alpha^3. Only their zero
  // test is used, and a constant factor does not change it.
  logic                  term_valid;
  logic                  term_accumulate;
  logic     [STEP_W-1:0] term_step;
  element_t [ LANES-1:0] term_s1;
  element_t [ LANES-1:0] term_s3;
  logic     [ LANES-1:0] term_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid      <= 1'b0;
      term_accumulate <= 1'b0;
    end else begin
      term_valid      <= capture_valid;
      term_accumulate <= capture_accumulate;
    end
  end

  element_t [LANES-1:0] next_s1;
  element_t [LANES-1:0] next_s3;
  logic     [LANES-1:0] next_parity;
  logic     [      3:0] extension_engine;

  assign extension_engine = capture_half ? 4'(LANES - 1) : 4'(NUM_ENGINES - 1);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      next_s1[k]     = '0;
      next_s3[k]     = '0;
      next_parity[k] = 1'b0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        next_parity[k] = next_parity[k] ^ capture_bits[e][k];
        if (capture_bits[e][k] && !(capture_last && 4'(e) == extension_engine)) begin
          next_s1[k] = next_s1[k] ^ POWER_S1[field][NUM_ENGINES-1-e];
          next_s3[k] = next_s3[k] ^ POWER_S3[field][NUM_ENGINES-1-e];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_accumulate) begin
      term_step   <= capture_step;
      term_s1     <= next_s1;
      term_s3     <= next_s3;
      term_parity <= next_parity;
    end
  end

  // Each lane of the accumulators takes the field from its own copy of
  // cross_code, registered one cycle later, to split the fan-out of the shift
  // select. cross_code settles at half_start, long before the first write of
  // the half-iteration.
  (* keep *) logic [LANES-1:0][1:0] lane_field;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_field <= '0;
    end else begin
      lane_field <= {LANES{field}};
    end
  end

  // accumulators, one read-modify-write of eight lines per cycle
  element_t [NUM_STEPS-1:0][LANES-1:0] accum_s1;
  element_t [NUM_STEPS-1:0][LANES-1:0] accum_s3;
  logic     [NUM_STEPS-1:0][LANES-1:0] accum_parity;
  element_t [    LANES-1:0]            old_s1;
  element_t [    LANES-1:0]            old_s3;
  logic     [    LANES-1:0]            old_parity;

  assign old_s1 = accum_s1[term_step];
  assign old_s3 = accum_s3[term_step];
  assign old_parity = accum_parity[term_step];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_s1     <= '0;
      accum_s3     <= '0;
      accum_parity <= '0;
    end else if (clear && accumulate) begin
      accum_s1     <= '0;
      accum_s3     <= '0;
      accum_parity <= '0;
    end else if (term_accumulate) begin
      for (int k = 0; k < LANES; k++) begin
        accum_s1[term_step][k] <= shift_element(old_s1[k], SHIFT_S1[lane_field[k]]) ^ term_s1[k];
        accum_s3[term_step][k] <= shift_element(old_s3[k], SHIFT_S3[lane_field[k]]) ^ term_s3[k];
        accum_parity[term_step][k] <= old_parity[k] ^ term_parity[k];
      end
    end
  end

  // a line checks when alpha S1, alpha^3 S3 and the parity are all zero
  always_comb begin
    for (int s = 0; s < NUM_STEPS; s++) begin
      for (int k = 0; k < LANES; k++) begin
        line_valid[LANES*s+k] = accum_s1[s][k] == '0 && !accum_parity[s][k] &&
            (code_t(cross_code) == 1 || accum_s3[s][k] == '0);
      end
    end
  end

  // The controller waits for the settle step only after the last write of a
  // half-iteration, so the pipeline behind the port tells whether it is busy.
  assign busy = capture_valid || term_valid;

`ifndef SYNTHESIS
  a_no_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !capture_valid && !term_valid)
  else $error("vx_convergence_syndrome: accumulators cleared with writes in flight");

  a_known_code :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> cross_code != CODE_RESERVED)
  else $error("vx_convergence_syndrome: write with a reserved code");

  a_lane_field_settled :
  assert property (@(posedge clk) disable iff (!rst_n) term_valid |-> lane_field == {LANES{field}})
  else $error("vx_convergence_syndrome: crossing code changed within a half-iteration");

  // held accumulators
  logic [$bits(accum_s1)+$bits(accum_s3)+$bits(accum_parity)-1:0] accumulators;
  logic [$bits({capture_step, capture_last, capture_half, capture_bits})-1:0] capture_registers;
  logic [$bits({term_step, term_s1, term_s3, term_parity})-1:0] term_registers;

  assign accumulators = {accum_s1, accum_s3, accum_parity};
  assign capture_registers = {capture_step, capture_last, capture_half, capture_bits};
  assign term_registers = {term_step, term_s1, term_s3, term_parity};

  a_accumulate_between_writes :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(accumulate) |-> !busy)
  else $error("vx_convergence_syndrome: accumulate changed with writes in flight");

  a_held_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !accumulate |=> $stable(accumulators))
  else $error("vx_convergence_syndrome: accumulator written while accumulate is off");

  a_capture_held_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !accumulate |=> $stable(capture_registers))
  else $error("vx_convergence_syndrome: write captured while accumulate is off");

  a_terms_held_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !accumulate |=> $stable(term_registers))
  else $error("vx_convergence_syndrome: terms formed while accumulate is off");

  c_writes_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !accumulate && term_valid ##1 !busy && $stable(
      accumulators
  ));
`endif

endmodule
