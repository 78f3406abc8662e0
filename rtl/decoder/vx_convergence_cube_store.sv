module vx_convergence_cube_store
  import vx_pkg::*;
#(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [NUM_ENGINES-1:0]             update_valid,
    input  logic [NUM_ENGINES-1:0][       3:0] update_bank,
    input  logic [NUM_ENGINES-1:0][ADDR_W-1:0] update_addr,
    input  logic [NUM_ENGINES-1:0][ WIDTH-1:0] update_data,
    input  logic [NUM_ENGINES-1:0]             update_fresh,
    input  logic                               pass_read,
    input  logic [     ADDR_W-1:0]             pass_addr,
    output logic [  NUM_BANKS-1:0][ WIDTH-1:0] pass_data,
    output logic                               busy
);

  // bank select
  logic [NUM_BANKS-1:0][NUM_ENGINES-1:0] hit;
  logic [NUM_BANKS-1:0]                  bank_valid;
  logic [NUM_BANKS-1:0][     ADDR_W-1:0] bank_addr;
  logic [NUM_BANKS-1:0][      WIDTH-1:0] bank_data;
  logic [NUM_BANKS-1:0]                  bank_fresh;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_addr[b]  = '0;
      bank_data[b]  = '0;
      bank_fresh[b] = 1'b0;
      for (int i = 0; i < NUM_ENGINES; i++) begin
        hit[b][i] = update_valid[i] && update_bank[i] == 4'(b);
        if (hit[b][i]) begin
          bank_addr[b] |= update_addr[i];
          bank_data[b] |= update_data[i];
          bank_fresh[b] |= update_fresh[i];
        end
      end
      bank_valid[b] = hit[b] != '0;
    end
  end

  // Bank selects are registered ahead of the read, to keep the update
  // decode off the read decode of the bank.
  logic [NUM_BANKS-1:0]             select_valid;
  logic [NUM_BANKS-1:0][ADDR_W-1:0] select_addr;
  logic [NUM_BANKS-1:0][ WIDTH-1:0] select_data;
  logic [NUM_BANKS-1:0]             select_fresh;

  // read-modify-write, one cycle from read to write
  logic [NUM_BANKS-1:0]             stage_valid;
  logic [NUM_BANKS-1:0][ADDR_W-1:0] stage_addr;
  logic [NUM_BANKS-1:0][ WIDTH-1:0] stage_data;
  logic [NUM_BANKS-1:0]             stage_fresh;
  logic [NUM_BANKS-1:0]             last_valid;
  logic [NUM_BANKS-1:0][ADDR_W-1:0] last_addr;
  logic [NUM_BANKS-1:0][ WIDTH-1:0] last_data;
  logic [NUM_BANKS-1:0][ WIDTH-1:0] read_data;
  logic [NUM_BANKS-1:0][ WIDTH-1:0] old_data;
  logic [NUM_BANKS-1:0][ WIDTH-1:0] new_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid <= '0;
      stage_valid  <= '0;
      last_valid   <= '0;
    end else begin
      select_valid <= bank_valid;
      stage_valid  <= select_valid;
      last_valid   <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_valid[b]) begin
        select_addr[b]  <= bank_addr[b];
        select_data[b]  <= bank_data[b];
        select_fresh[b] <= bank_fresh[b];
      end
      if (select_valid[b]) begin
        stage_addr[b]  <= select_addr[b];
        stage_data[b]  <= select_data[b];
        stage_fresh[b] <= select_fresh[b];
      end
      if (stage_valid[b]) begin
        last_addr[b] <= stage_addr[b];
        last_data[b] <= new_data[b];
      end
    end
  end

  // The register file returns the old word when it is read in the cycle of
  // its write, so the word written in the previous cycle is forwarded.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      old_data[b] = (last_valid[b] && last_addr[b] == stage_addr[b]) ? last_data[b] : read_data[b];
      new_data[b] = stage_fresh[b] ? stage_data[b] : old_data[b] ^ stage_data[b];
    end
  end

  // Every bank takes a register file macro, although it lies below the size
  // at which the wrapper would choose one, because the macros of the three
  // stores take less area than their flip-flops.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    vx_regfile_1r1w #(
        .DEPTH    (DEPTH),
        .WIDTH    (WIDTH),
        .USE_MACRO(1'b1)
    ) u_bank (
        .clk         (clk),
        .write_enable(stage_valid[b]),
        .write_addr  (stage_addr[b]),
        .write_data  (new_data[b]),
        .read_enable (select_valid[b] || pass_read),
        .read_addr   (pass_read ? pass_addr : select_addr[b]),
        .read_data   (read_data[b])
    );
  end

  assign pass_data = read_data;
  assign busy = update_valid != '0 || select_valid != '0 || stage_valid != '0;

`ifndef SYNTHESIS
  // every accumulator bank takes at most one update per cycle
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_one_update_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit[b]))
    else $error("vx_convergence_cube_store: bank %0d takes updates %b", b, $sampled(hit[b]));
  end

  // every address formed lies below the depth, which the legal shapes fill
  for (genvar i = 0; i < NUM_ENGINES; i++) begin : g_update_check
    a_update_in_store :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_valid[i] |-> 32'(update_addr[i]) < DEPTH)
    else
      $error("vx_convergence_cube_store: update %0d at word %0d of %0d", i,
             $sampled(update_addr[i]), DEPTH);
  end

  a_pass_in_store :
  assert property (@(posedge clk) disable iff (!rst_n) pass_read |-> 32'(pass_addr) < DEPTH)
  else
    $error("vx_convergence_cube_store: pass read at word %0d of %0d", $sampled(pass_addr), DEPTH);

  a_pass_after_updates :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_read |-> update_valid == '0 && select_valid == '0 && stage_valid == '0)
  else $error("vx_convergence_cube_store: pass read with updates in flight");
`endif

endmodule
