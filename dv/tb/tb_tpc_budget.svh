  import "DPI-C" function real tb_process_time();

  // Processor time between consecutive rising edges, checked only in the
  // tests that ask for it with +cycle_budget, because a cycle of the netlist
  // costs far more. The first interval runs from the loading of the C file,
  // so that it holds every process of time zero, and its budget also covers
  // the end of the build and the loading of the test folder.
  // The state is set in an initial block, because a variable initializer
  // changes the random draws of every other block in the simulator.
  localparam real START_BUDGET_S = 10.0;
  localparam real CYCLE_BUDGET_S = 2.0;

  logic budget_on;
  logic budget_started;
  real budget_last_time;
  real budget_start_up;
  real budget_worst;
  int unsigned budget_worst_cycle;

  initial begin
    budget_on = $test$plusargs("cycle_budget");
    budget_started = 1'b0;
    budget_last_time = 0.0;
    budget_start_up = 0.0;
    budget_worst = 0.0;
    budget_worst_cycle = 0;
  end

  always @(posedge clk) begin
    real now;
    real spent;
    if (budget_on) begin
      now = tb_process_time();
      spent = now - budget_last_time;
      budget_last_time = now;
      if (!budget_started) begin
        budget_started = 1'b1;
        budget_start_up = spent;
        if (spent > START_BUDGET_S) begin
          fail_now($sformatf("start-up took %0.3f s of processor time, budget %0.1f s", spent,
                             START_BUDGET_S));
        end
      end else begin
        if (spent > budget_worst) begin
          budget_worst = spent;
          budget_worst_cycle = cycle;
        end
        if (spent > CYCLE_BUDGET_S) begin
          fail_now($sformatf("cycle %0d took %0.3f s of processor time, budget %0.1f s", cycle,
                             spent, CYCLE_BUDGET_S));
        end
      end
    end
  end

  // the first timed cycle is cycle 1
  final begin
    if (budget_on && budget_worst_cycle != 0) begin
      $display("%s: %0.3f ms of processor time up to the first edge, %0.3f ms in cycle %0d",
               test_name, budget_start_up * 1e3, budget_worst * 1e3, budget_worst_cycle);
    end
  end
