// FIFO checker against a queue model

module prim_fifo_check #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Cycles = 20000,
    parameter logic [63:0] Seed = 64'h1
) (
    input logic clk_i
);

  typedef struct packed {
    logic [11:0] payload;
    logic [3:0]  tag;
  } entry_t;

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic rst_n;
  logic flush;
  logic push;
  entry_t push_data;
  logic full;
  logic pop;
  entry_t pop_data;
  logic empty;
  logic [CountW-1:0] count;

  int passed;
  int failed;
  bit done;

  entry_t model[$];
  logic [63:0] rng;

  hf_fifo #(
      .T    (entry_t),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .push_i     (push),
      .push_data_i(push_data),
      .full_o     (full),
      .pop_i      (pop),
      .pop_data_o (pop_data),
      .empty_o    (empty),
      .count_o    (count)
  );

  // Draw from a fixed-seed xorshift generator
  function automatic logic [31:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("prim_fifo: Depth %0d %s mismatch at %0t", Depth, what, $time);
    end
  endtask

  // Compare the outputs with the model
  task automatic check_outputs();
    check(empty == (model.size() == 0), "empty");
    check(full == (model.size() == Depth), "full");
    check(int'(count) == model.size(), "count");
    if (model.size() != 0) check(pop_data == model[0], "data");
  endtask

  initial begin
    int unsigned push_pct;
    int unsigned pop_pct;
    rng = Seed;
    passed = 0;
    failed = 0;
    done = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      check_outputs();

      // Reset in mid-traffic once
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        model.delete();
        push  = 1'b0;
        pop   = 1'b0;
        flush = 1'b0;
        @(negedge clk_i);
        check_outputs();
        rst_n = 1'b1;
        continue;
      end

      // Alternate fill-heavy and drain-heavy phases
      push_pct = ((cycle / 64) % 2 == 0) ? 75 : 30;
      pop_pct = ((cycle / 64) % 2 == 0) ? 30 : 75;

      flush = (next_rand() % 100) < 2;
      push = !full && ((next_rand() % 100) < push_pct);
      pop = !empty && ((next_rand() % 100) < pop_pct);
      push_data = entry_t'(next_rand());

      if (flush) begin
        model.delete();
      end else begin
        if (pop) void'(model.pop_front());
        if (push) model.push_back(push_data);
      end
    end

    @(negedge clk_i);
    check_outputs();
    push  = 1'b0;
    pop   = 1'b0;
    flush = 1'b0;
    $display("prim_fifo: Depth %0d done, %0d checks, %0d failed", Depth, passed + failed, failed);
    done = 1'b1;
  end

endmodule
