// First-word fall-through FIFO in flops

module hf_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              flush_i,
    input  logic              push_i,
    input  T                  push_data_i,
    output logic              full_o,
    input  logic              pop_i,
    output T                  pop_data_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  T mem_q[Depth];

  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_d;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_d;
  logic [CountW-1:0] count_q;

  logic do_push;
  logic do_pop;

  assign full_o  = count_q == CountW'(Depth);
  assign empty_o = count_q == '0;
  assign count_o = count_q;

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  // Advance pointers and count, a flush drops everything in the same cycle
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end else begin
      if (do_push) begin
        wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + PtrW'(1);
      end
      if (do_pop) begin
        rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + PtrW'(1);
      end
      if (do_push && !do_pop) begin
        count_d = count_q + CountW'(1);
      end else if (do_pop && !do_push) begin
        count_d = count_q - CountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Store entries, data is not reset
  always_ff @(posedge clk_i) begin
    if (do_push && !flush_i) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = mem_q[rd_ptr_q];

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 1)
    else $fatal(1, "hf_fifo needs Depth >= 1");
  end

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o));
  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && empty_o));
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, count_q} <= (CountW + 1)'(Depth));
  a_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, wr_ptr_q} < (PtrW + 1)'(Depth) && {1'b0, rd_ptr_q} < (PtrW + 1)'(Depth));
  a_ptr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q == '0 || count_q == CountW'(Depth)) == (wr_ptr_q == rd_ptr_q));
`endif

endmodule
