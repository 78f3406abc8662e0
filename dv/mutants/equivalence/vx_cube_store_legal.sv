module vx_cube_store_legal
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

  // The legal-use rules of the store are applied to the free inputs instead
  // of being assumed, because the ABC engine folds assumptions into the
  // property and signal correspondence then finds no equal memory words. A
  // legal input passes unchanged and an illegal one is made legal.
  logic [NUM_ENGINES-1:0]             legal_valid;
  logic [NUM_ENGINES-1:0][ADDR_W-1:0] legal_addr;
  logic                               legal_read;
  logic [     ADDR_W-1:0]             legal_read_addr;

  // one update per bank, below the depth
  always_comb begin
    for (int i = 0; i < NUM_ENGINES; i++) begin
      legal_valid[i] = update_valid[i];
      legal_addr[i]  = update_addr[i];
      if (rst_n) begin
        for (int j = 0; j < i; j++) begin
          if (update_valid[j] && update_bank[j] == update_bank[i]) begin
            legal_valid[i] = 1'b0;
          end
        end
        if (update_valid[i] && 32'(update_addr[i]) >= DEPTH) begin
          legal_addr[i] = '0;
        end
      end
    end
  end

  // pass reads only once the updates have landed, below the depth even in reset
  always_comb begin
    legal_read      = pass_read && !(rst_n && busy);
    legal_read_addr = pass_addr;
    if (pass_read && 32'(pass_addr) >= DEPTH) begin
      legal_read_addr = '0;
    end
  end

  vx_convergence_cube_store #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .update_valid(legal_valid),
      .update_bank (update_bank),
      .update_addr (legal_addr),
      .update_data (update_data),
      .update_fresh(update_fresh),
      .pass_read   (legal_read),
      .pass_addr   (legal_read_addr),
      .pass_data   (pass_data),
      .busy        (busy)
  );

endmodule

module vx_cube_store_pair
  import vx_pkg::*;
#(
    parameter  int unsigned WORD_DEPTH  = 18,
    parameter  int unsigned WORD_WIDTH  = LANES * 8,
    parameter  int unsigned ROW_DEPTH   = MAX_FLAT_ROWS / NUM_BANKS,
    parameter  int unsigned ROW_WIDTH   = 8,
    localparam int unsigned WORD_ADDR_W = $clog2(WORD_DEPTH),
    localparam int unsigned ROW_ADDR_W  = $clog2(ROW_DEPTH)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [NUM_ENGINES-1:0]                    word_update_valid,
    input  logic [NUM_ENGINES-1:0][              3:0] word_update_bank,
    input  logic [NUM_ENGINES-1:0][WORD_ADDR_W-1:0]   word_update_addr,
    input  logic [NUM_ENGINES-1:0][ WORD_WIDTH-1:0]   word_update_data,
    input  logic [NUM_ENGINES-1:0]                    word_update_fresh,
    input  logic                                      word_pass_read,
    input  logic [WORD_ADDR_W-1:0]                    word_pass_addr,
    output logic [  NUM_BANKS-1:0][ WORD_WIDTH-1:0]   word_pass_data,
    output logic                                      word_busy,
    input  logic [NUM_ENGINES-1:0]                    row_update_valid,
    input  logic [NUM_ENGINES-1:0][              3:0] row_update_bank,
    input  logic [NUM_ENGINES-1:0][ ROW_ADDR_W-1:0]   row_update_addr,
    input  logic [NUM_ENGINES-1:0][  ROW_WIDTH-1:0]   row_update_data,
    input  logic [NUM_ENGINES-1:0]                    row_update_fresh,
    input  logic                                      row_pass_read,
    input  logic [ ROW_ADDR_W-1:0]                    row_pass_addr,
    output logic [  NUM_BANKS-1:0][  ROW_WIDTH-1:0]   row_pass_data,
    output logic                                      row_busy
);

  vx_cube_store_legal #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(WORD_WIDTH)
  ) u_word (
      .clk         (clk),
      .rst_n       (rst_n),
      .update_valid(word_update_valid),
      .update_bank (word_update_bank),
      .update_addr (word_update_addr),
      .update_data (word_update_data),
      .update_fresh(word_update_fresh),
      .pass_read   (word_pass_read),
      .pass_addr   (word_pass_addr),
      .pass_data   (word_pass_data),
      .busy        (word_busy)
  );

  vx_cube_store_legal #(
      .DEPTH(ROW_DEPTH),
      .WIDTH(ROW_WIDTH)
  ) u_row (
      .clk         (clk),
      .rst_n       (rst_n),
      .update_valid(row_update_valid),
      .update_bank (row_update_bank),
      .update_addr (row_update_addr),
      .update_data (row_update_data),
      .update_fresh(row_update_fresh),
      .pass_read   (row_pass_read),
      .pass_addr   (row_pass_addr),
      .pass_data   (row_pass_data),
      .busy        (row_busy)
  );

endmodule
