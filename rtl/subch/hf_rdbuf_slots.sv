// Read slot fill and arrival order

module hf_rdbuf_slots
  import hf_pkg::*;
  import hf_rdbuf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // AXI read data
    input  logic      r_valid_i,
    input  hf_axi_r_t r_i,
    output logic      r_ready_o,

    // Read records from the scheduler
    input logic                        rd_issue_valid_i,
    input logic        [HF_RCTX_W-1:0] rd_issue_ctx_i,
    input hf_rd_meta_t                 rd_issue_meta_i,

    input logic [Cfg.NumHosts-1:0] host_retire_i,

    // Captured beats to the fast check
    output logic    chk_in_valid_o,
    output chk_in_t chk_in_o,

    // Fast check result of every line
    input logic      chk_valid_i,
    input chk_line_t chk_i,

    // Lines to and from the corrector
    output logic      corr_in_valid_o,
    input  logic      corr_in_ready_i,
    output corr_in_t  corr_in_o,
    input  logic      corr_out_valid_i,
    input  corr_out_t corr_out_i,

    // Corrected, uncorrectable and AXI error lines
    output logic         rec_valid_o,
    output hf_corr_rec_t rec_o,

    // Final slots in arrival order
    output logic   release_valid_o,
    output order_t release_o,

    // Slot read port
    input  logic                        slot_re_i,
    input  logic        [HF_RCTX_W-1:0] slot_raddr_i,
    output slot_word_t                  slot_rdata_o,
    output hf_line_st_e                 slot_state_o,
    output logic                        slot_failed_only_o
);

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned HostIdxW = (NumHosts > 1) ? $clog2(NumHosts) : 1;
  localparam int unsigned NumSlots = Cfg.RdCtx;
  localparam int unsigned ArrivalDepth = 4;
  localparam int unsigned ArrivalCountW = $clog2(ArrivalDepth + 1);
  localparam int unsigned FlightW = 2;
  localparam int unsigned OrderCountW = $clog2(NumSlots + 1);

  // R capture and record lookup
  logic r_valid_q;
  logic [HF_RCTX_W-1:0] r_slot_q;
  logic [HF_DATA_W-1:0] r_data_q;
  logic [HF_CHECK_W-1:0] r_user_q;
  logic [1:0] r_resp_q;
  hf_rd_meta_t rec_meta;

  // Check in flight
  logic chk_mid_valid_q;
  logic [FlightW:0] r_in_flight;

  // Arrival queue, used while the slot write port is taken
  chk_line_t arrival;
  chk_line_t arrival_head;
  logic arrival_valid;
  logic arrival_push;
  logic arrival_pop;
  logic arrival_full;
  logic arrival_empty;
  logic [ArrivalCountW-1:0] arrival_count;
  logic arrival_skip_corr;
  logic arrival_to_corr;
  logic arrival_write;

  // Slot write
  hf_line_st_e line_state;
  logic slot_we;
  logic [HF_RCTX_W-1:0] slot_waddr;
  slot_word_t slot_wdata;
  hf_line_st_e slot_state_q[NumSlots];
  logic [NumSlots-1:0] slot_failed_only_q;
  logic [NumSlots-1:0] slot_wait_q;

  // Line records
  logic rec_valid_q;
  hf_corr_rec_t rec_q;

  // Arrival order and release
  order_t order_push_data;
  order_t order_head;
  logic order_empty;
  logic order_full;
  logic release_valid;
  // The fill level is checked by the queue itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OrderCountW-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Store read records at issue
  hf_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(hf_rd_meta_t))
  ) u_rec_ram (
      .clk_i  (clk_i),
      .we_i   (rd_issue_valid_i),
      .waddr_i(rd_issue_ctx_i),
      .wdata_i(rd_issue_meta_i),
      .wmask_i('1),
      .re_i   (r_valid_i && r_ready_o),
      .raddr_i(r_i.id[HF_RCTX_W-1:0]),
      .rdata_o(rec_meta)
  );

  // Take R only when the arrival queue can hold every beat already in the check
  assign r_in_flight = (FlightW + 1)'(r_valid_q) + (FlightW + 1)'(chk_mid_valid_q) +
                       (FlightW + 1)'(chk_valid_i);
  assign r_ready_o = (ArrivalCountW + 1)'(arrival_count) + (ArrivalCountW + 1)'(r_in_flight) <
                     (ArrivalCountW + 1)'(ArrivalDepth);

  // Capture R beside the record read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q       <= 1'b0;
      chk_mid_valid_q <= 1'b0;
    end else begin
      r_valid_q       <= r_valid_i && r_ready_o;
      chk_mid_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_o) begin
      r_slot_q <= r_i.id[HF_RCTX_W-1:0];
      r_data_q <= r_i.data;
      r_user_q <= r_i.user;
      r_resp_q <= r_i.resp;
    end
  end

  // Send the beat to the fast check with its record
  assign chk_in_valid_o = r_valid_q;
  assign chk_in_o.meta.slot = r_slot_q;
  assign chk_in_o.meta.meta = rec_meta;
  assign chk_in_o.data = r_data_q;
  assign chk_in_o.user = r_user_q;
  assign chk_in_o.resp = r_resp_q;

  // Write every line into its slot on arrival, through the queue when the port is taken
  assign arrival_valid = chk_valid_i || !arrival_empty;
  assign arrival = arrival_empty ? chk_i : arrival_head;

  // Decide whether the line needs the corrector
  // A plain read of a retiring host is discarded at its port, so it skips the corrector. Merge
  // reads always take it, because their write-back stores the result under a valid code.
  assign arrival_skip_corr = arrival.meta.meta.kind == HF_KIND_HOST &&
                             host_retire_i[HostIdxW'(arrival.meta.meta.host)];
  assign arrival_to_corr = arrival.result == HF_CHK_CORRECT && !arrival_skip_corr;

  assign corr_in_valid_o = arrival_valid && arrival_to_corr && !corr_out_valid_i;
  assign arrival_write = arrival_valid && !corr_out_valid_i &&
                         (!arrival_to_corr || corr_in_ready_i);
  assign arrival_pop = arrival_write && !arrival_empty;
  assign arrival_push = chk_valid_i && !(arrival_write && arrival_empty);

  hf_fifo #(
      .T    (chk_line_t),
      .Depth(ArrivalDepth)
  ) u_arrival (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (arrival_push),
      .push_data_i(chk_i),
      .full_o     (arrival_full),
      .pop_i      (arrival_pop),
      .pop_data_o (arrival_head),
      .empty_o    (arrival_empty),
      .count_o    (arrival_count)
  );

  // Pass lines to the corrector in arrival order
  assign corr_in_o.meta = arrival.meta;
  assign corr_in_o.data = arrival.data;
  assign corr_in_o.remainder = arrival.remainder;

  // Map the verdict to the line state, a corrector line is final only when it returns
  always_comb begin
    unique case (arrival.result)
      HF_CHK_CLEAN:  line_state = HF_LINE_CLEAN;
      HF_CHK_POISON: line_state = HF_LINE_POISON;
      default:       line_state = HF_LINE_UNCORR;
    endcase
  end

  // Give the corrected line the write port first
  assign slot_we = corr_out_valid_i || arrival_write;
  assign slot_waddr = corr_out_valid_i ? corr_out_i.meta.slot : arrival.meta.slot;
  assign slot_wdata.meta = corr_out_valid_i ? corr_out_i.meta.meta : arrival.meta.meta;
  assign slot_wdata.data = corr_out_valid_i ? corr_out_i.data : arrival.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumSlots; i++) slot_state_q[i] <= HF_LINE_CLEAN;
      slot_wait_q        <= '0;
      slot_failed_only_q <= '0;
    end else if (corr_out_valid_i) begin
      slot_state_q[corr_out_i.meta.slot] <= corr_out_i.uncorr ? HF_LINE_UNCORR : HF_LINE_CORRECTED;
      slot_wait_q[corr_out_i.meta.slot] <= 1'b0;
      slot_failed_only_q[corr_out_i.meta.slot] <= corr_out_i.failed_only && !corr_out_i.uncorr;
    end else if (arrival_write) begin
      slot_state_q[arrival.meta.slot]       <= line_state;
      slot_wait_q[arrival.meta.slot]        <= arrival_to_corr;
      slot_failed_only_q[arrival.meta.slot] <= 1'b0;
    end
  end

  // Read the slot word and its state flags together
  hf_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(slot_word_t))
  ) u_slot_ram (
      .clk_i  (clk_i),
      .we_i   (slot_we),
      .waddr_i(slot_waddr),
      .wdata_i(slot_wdata),
      .wmask_i('1),
      .re_i   (slot_re_i),
      .raddr_i(slot_raddr_i),
      .rdata_o(slot_rdata_o)
  );

  assign slot_state_o       = slot_state_q[slot_raddr_i];
  assign slot_failed_only_o = slot_failed_only_q[slot_raddr_i];

  // Record corrector results and AXI read errors as they are written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rec_valid_q <= 1'b0;
    else rec_valid_q <= corr_out_valid_i || (arrival_write && arrival.result == HF_CHK_AXI_ERR);
  end

  always_ff @(posedge clk_i) begin
    if (corr_out_valid_i) begin
      rec_q.kind        <= corr_out_i.meta.meta.kind;
      rec_q.demand      <= corr_out_i.meta.meta.demand;
      rec_q.host        <= corr_out_i.meta.meta.host;
      rec_q.line        <= corr_out_i.meta.meta.line;
      rec_q.uncorr      <= corr_out_i.uncorr;
      rec_q.axi_err     <= 1'b0;
      rec_q.dev_count   <= corr_out_i.dev_count;
      rec_q.failed_only <= corr_out_i.failed_only;
    end else if (arrival_write) begin
      rec_q.kind        <= arrival.meta.meta.kind;
      rec_q.demand      <= arrival.meta.meta.demand;
      rec_q.host        <= arrival.meta.meta.host;
      rec_q.line        <= arrival.meta.meta.line;
      rec_q.uncorr      <= 1'b1;
      rec_q.axi_err     <= 1'b1;
      rec_q.dev_count   <= '0;
      rec_q.failed_only <= 1'b0;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;

  // Queue slots in R arrival order
  assign order_push_data.merge = arrival.meta.meta.kind != HF_KIND_HOST;
  assign order_push_data.host = arrival.meta.meta.host;
  assign order_push_data.slot = arrival.meta.slot;

  hf_fifo #(
      .T    (order_t),
      .Depth(NumSlots)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (arrival_write),
      .push_data_i(order_push_data),
      .full_o     (order_full),
      .pop_i      (release_valid),
      .pop_data_o (order_head),
      .empty_o    (order_empty),
      .count_o    (order_count)
  );

  // Release the oldest slot once the corrector has returned it
  assign release_valid = !order_empty && !slot_wait_q[order_head.slot];

  assign release_valid_o = release_valid;
  assign release_o = order_head;

`ifndef SYNTHESIS
  // Slot lifetimes, kept for the assertions only
  logic [NumSlots-1:0] slot_busy_q;
  logic [NumSlots-1:0] slot_filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q   <= '0;
      slot_filled_q <= '0;
    end else begin
      if (rd_issue_valid_i) slot_busy_q[rd_issue_ctx_i] <= 1'b1;
      if (slot_re_i) begin
        slot_busy_q[slot_raddr_i]   <= 1'b0;
        slot_filled_q[slot_raddr_i] <= 1'b0;
      end
      if (chk_valid_i) slot_filled_q[chk_i.meta.slot] <= 1'b1;
    end
  end

  initial begin
    assert (NumSlots == (1 << HF_RCTX_W))
    else $fatal(1, "hf_rdbuf_slots needs RdCtx == 2**HF_RCTX_W");
  end

  // AXI identifiers name live slots
  a_r_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i |-> r_i.id[HF_AXI_ID_W-1:HF_RCTX_W] == '0 && r_i.last);
  a_r_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i |-> slot_busy_q[r_i.id[HF_RCTX_W-1:0]]);
  a_rd_issue_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_issue_valid_i |-> !slot_busy_q[rd_issue_ctx_i]);
  a_slot_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_valid_i |-> slot_busy_q[chk_i.meta.slot] && !slot_filled_q[chk_i.meta.slot]);

  // The R flow control counts exactly two check stages
  a_chk_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_valid_i == $past(chk_mid_valid_q));
  a_rctx_free_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_re_i |-> slot_busy_q[slot_raddr_i] && slot_filled_q[slot_raddr_i]);

  // Queues never overflow because of the context caps
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrival_write |-> !order_full);

  // Only a slot that waits for the corrector holds up the release, and the corrector
  // returns each line within its latency, so far fewer lines than slots arrive meanwhile
  a_order_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_full);
  a_arrival_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrival_push |-> !arrival_full);
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i && !r_ready_o |=> r_valid_i && $stable(
      r_i
  ));

  // Corrected lines return to slots that wait for them, one result per line
  a_corr_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_out_valid_i |-> slot_wait_q[corr_out_i.meta.slot]);
  a_corr_enter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_in_valid_o && corr_in_ready_i |-> !slot_wait_q[arrival.meta.slot]);
  a_release_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid |-> slot_filled_q[order_head.slot]);
  a_release_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid && !order_head.merge |-> 32'(order_head.host) < NumHosts);
`endif

endmodule
