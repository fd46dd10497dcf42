// Ingress FIFO over a RAM

module hf_ingress_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 16,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              push_i,
    input  T                  push_data_i,
    output logic              full_o,
    input  logic              pop_i,
    output T                  pop_data_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCntW = 2;

  // Entry count over RAM, read in flight and output stage
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic do_push;
  logic do_pop;

  // RAM pointers
  logic [CountW-1:0] ram_count_q;
  logic [CountW-1:0] ram_count_d;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic ram_write;
  logic ram_read;
  logic read_pending_q;
  logic [Width-1:0] ram_rdata;

  // Output stage, slot 0 is the head
  logic [OutDepth-1:0] out_valid_q;
  logic [OutDepth-1:0] out_valid_d;
  T [OutDepth-1:0] out_q;
  T [OutDepth-1:0] out_d;
  logic [OutCntW-1:0] out_count;
  logic [OutCntW-1:0] out_kept;
  logic [OutCntW-1:0] out_landing;
  logic [OutCntW-1:0] out_count_d;
  logic bypass;
  T first_arrival;

  assign full_o = count_q == CountW'(Depth);
  assign empty_o = !out_valid_q[0];
  assign count_o = count_q;

  assign do_push = push_i && !full_o;
  assign do_pop = pop_i && out_valid_q[0];

  // Count entries in the output stage after this cycle's pop and read data
  assign out_count = OutCntW'(out_valid_q[0]) + OutCntW'(out_valid_q[1]);
  assign out_kept = out_count - OutCntW'(do_pop);
  assign out_landing = out_kept + OutCntW'(read_pending_q);

  // Read the RAM one cycle ahead while the output stage has room for the word.
  // A push into an empty RAM goes straight to the output stage, so a request
  // reaches the head one cycle after it is accepted, as in a flop FIFO.
  assign ram_read = ram_count_q != '0 && out_landing < OutCntW'(OutDepth);
  assign bypass = do_push && ram_count_q == '0 && out_landing < OutCntW'(OutDepth);
  assign ram_write = do_push && !bypass;

  hf_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .wmask_i('1),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // Advance the RAM pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + PtrW'(1);
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + PtrW'(1);
      end
      ram_count_q    <= ram_count_d;
      read_pending_q <= ram_read;
    end
  end

  assign ram_count_d   = ram_count_q + CountW'(ram_write) - CountW'(ram_read);

  // Fill the output stage in order: kept entries, RAM word, bypassed push
  assign first_arrival = read_pending_q ? T'(ram_rdata) : push_data_i;

  always_comb begin
    out_d[0] = (do_pop && out_valid_q[1]) ? out_q[1] : first_arrival;
    out_d[1] = (out_kept == OutCntW'(1)) ? first_arrival : push_data_i;
  end

  assign out_count_d = out_landing + OutCntW'(bypass);
  assign out_valid_d = {out_count_d == OutCntW'(2), out_count_d != '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= out_valid_d;
    end
  end

  // Load a slot when it empties or shifts, data is not reset
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < OutDepth; slot++) begin
      if (do_pop || !out_valid_q[slot]) begin
        out_q[slot] <= out_d[slot];
      end
    end
  end

  assign pop_data_o = out_q[0];

  // Count every entry
  assign count_d = count_q + CountW'(do_push) - CountW'(do_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

`ifndef SYNTHESIS
  // Track which RAM slots hold an entry
  logic [Depth-1:0] slot_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_full_q <= '0;
    end else begin
      if (ram_write) begin
        slot_full_q[wr_ptr_q] <= 1'b1;
      end
      if (ram_read) begin
        slot_full_q[rd_ptr_q] <= 1'b0;
      end
    end
  end

  initial begin
    assert (Depth >= OutDepth)
    else $fatal(1, "hf_ingress_fifo needs Depth >= 2");
  end

  // Handshakes and counts
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o));
  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && empty_o));
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, count_q} <= (CountW + 1)'(Depth));
  a_ram_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, ram_count_q} <= (CountW + 1)'(Depth));
  a_count_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q) == 32'(ram_count_q) + 32'(read_pending_q) + 32'(out_count));

  // RAM slots
  a_read_full_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read |-> slot_full_q[rd_ptr_q]);
  a_write_empty_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_write |-> !slot_full_q[wr_ptr_q]);
  a_slot_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'($countones(
      slot_full_q
  )) == 32'(ram_count_q));
  a_no_same_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ram_read && ram_write && rd_ptr_q == wr_ptr_q));

  // Output stage
  a_out_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q[1] |-> out_valid_q[0]);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(out_count) + 32'(read_pending_q) <= OutDepth);
  a_no_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q != '0) == out_valid_q[0]);
  a_prefetch_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_count_q != '0 |-> 32'(out_count) + 32'(read_pending_q) == OutDepth);
`endif

endmodule
