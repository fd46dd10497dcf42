// Scheduler issue path

module hf_sched_issue
  import hf_pkg::*;
#(
    // Sizes here are fixed by the credit loops, not by the build
    /* verilator lint_off UNUSEDPARAM */
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Space taken by the check stage
    input  logic use_ar_i,
    input  logic use_wq_i,
    output logic ar_ok_o,
    output logic wq_ok_o,

    // Issue stage
    input logic                       c_read_i,
    input logic                       c_write_i,
    input logic                       c_rmw_i,
    // Host, tag and generation go to the return path instead
    /* verilator lint_off UNUSEDSIGNAL */
    input hf_desc_t                   c_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [HF_RCTX_W-1:0] c_rctx_i,
    input logic       [HF_WCTX_W-1:0] c_wctx_i,
    input hf_layout_t                 c_layout_i,

    // Write-backs
    input  logic                           wbk_take_i,
    input  hf_wbk_t                        wbk_i,
    output logic                           wbk_room_o,
    output logic       [    HF_WCTX_W-1:0] wbk_wctx_o,
    input  logic       [HF_SUB_LINE_W-1:0] wbk_line_i,
    input  hf_layout_t                     wbk_layout_i,

    // Write buffer reads
    output logic                  wb_rd_req_o,
    output logic [HF_ENTRY_W-1:0] wb_rd_entry_o,
    input  logic                  wb_rd_gnt_i,
    input  logic                  wb_rd_valid_i,
    input  logic [ HF_DATA_W-1:0] wb_rd_data_i,

    // AXI commands and write data
    output logic       ar_valid_o,
    output hf_axi_ax_t ar_o,
    input  logic       ar_ready_i,
    output logic       aw_valid_o,
    output hf_axi_ax_t aw_o,
    input  logic       aw_ready_i,
    output logic       w_valid_o,
    output hf_axi_w_t  w_o,
    input  logic       w_ready_i,

    // Error injection, with enable and subchannel already folded into inj_hit_i
    input  logic    inj_hit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_inj_t inj_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    inj_fired_o
);

  // Queue depths cover the credit loop of each path at one command a cycle
  localparam int unsigned ArDepth = 4;
  localparam int unsigned WqDepth = 8;
  localparam int unsigned WbkDepth = 2;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned FetchDepth = ReadLatency + 1;
  localparam int unsigned OutDepth = 6;
  localparam int unsigned ArCntW = $clog2(ArDepth + 1);
  localparam int unsigned WqCntW = $clog2(WqDepth + 1);
  localparam int unsigned WbkCntW = $clog2(WbkDepth + 1);
  localparam int unsigned FetchCntW = $clog2(FetchDepth + 1);
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [HF_WCTX_W-1:0]     wctx;
    logic [HF_ENTRY_W-1:0]    entry;
    logic                     poison;
    hf_layout_t               layout;
    logic [HF_SUB_LINE_W-1:0] line;
  } wreq_t;

  typedef struct packed {
    logic [HF_WCTX_W-1:0]     wctx;
    logic [HF_SUB_LINE_W-1:0] line;
  } enc_meta_t;

  // Read commands
  logic [ArCntW-1:0] ar_credit_d;
  logic [ArCntW-1:0] ar_credit_q;
  logic ar_push;
  hf_axi_ax_t ar_push_data;
  logic ar_full;
  logic ar_empty;
  logic [ArCntW-1:0] ar_count;
  logic ar_pop;

  // Write data requests
  logic [WqCntW-1:0] wq_credit_d;
  logic [WqCntW-1:0] wq_credit_q;
  logic wq_push;
  wreq_t wq_push_data;
  logic wq_full;
  logic wq_empty;
  logic [WqCntW-1:0] wq_count;
  wreq_t wq_head;
  logic wq_pop;

  // Write-backs waiting for the encoder
  logic wbk_room_q;
  logic [WbkCntW-1:0] wbk_count_d;
  logic wbk_full;
  logic wbk_empty;
  logic [WbkCntW-1:0] wbk_count;
  // Write-backs carry no key ID to the encoder before the cipher is built
  /* verilator lint_off UNUSEDSIGNAL */
  hf_wbk_t wbk_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wbk_enter;

  // Fetches in flight to the write buffer
  logic fetch_full;
  logic fetch_empty;
  logic [FetchCntW-1:0] fetch_count;
  // The entry number is spent once the fetch is granted
  /* verilator lint_off UNUSEDSIGNAL */
  wreq_t fetch_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ReadLatency-1:0] grant_pipe_q;
  logic grant;
  logic suppress;
  logic [OutCntW-1:0] need_out;

  // Encoder
  logic enc_in_valid;
  logic [HF_DATA_W-1:0] enc_in_data;
  logic enc_in_poison;
  hf_layout_t enc_in_layout;
  enc_meta_t enc_in_meta;
  logic enc_out_valid;
  logic [HF_DATA_W-1:0] enc_out_data;
  logic [HF_CHECK_W-1:0] enc_out_user;
  enc_meta_t enc_out_meta;
  logic inj_match;
  logic [HF_DATA_W+HF_CHECK_W-1:0] enc_in_inject;

  // Output queues
  logic [OutCntW-1:0] aw_credit_d;
  logic [OutCntW-1:0] aw_credit_q;
  logic [OutCntW-1:0] w_credit_d;
  logic [OutCntW-1:0] w_credit_q;
  logic out_take;
  hf_axi_ax_t aw_push_data;
  logic aw_full;
  logic aw_empty;
  logic [OutCntW-1:0] aw_count;
  logic aw_pop;
  logic wd_full;
  logic wd_empty;
  logic [OutCntW-1:0] wd_count;
  logic [HF_DATA_W-1:0] wd_head;
  logic wu_full;
  logic wu_empty;
  logic [OutCntW-1:0] wu_count;
  logic [HF_CHECK_W-1:0] wu_head;
  logic w_pop;

  // Count read command space
  assign ar_pop  = ar_valid_o && ar_ready_i;
  assign ar_ok_o = ar_credit_q != '0;

  always_comb begin
    ar_credit_d = ar_credit_q;
    if (use_ar_i && !ar_pop) ar_credit_d = ar_credit_q - ArCntW'(1);
    else if (!use_ar_i && ar_pop) ar_credit_d = ar_credit_q + ArCntW'(1);
  end

  // Queue reads and partial-write reads
  assign ar_push            = c_read_i || c_rmw_i;
  assign ar_push_data.id    = {1'b0, c_rctx_i};
  assign ar_push_data.addr  = {c_desc_i.line, 6'b0};
  assign ar_push_data.len   = '0;
  assign ar_push_data.size  = HF_AXI_SIZE_64B;
  assign ar_push_data.burst = HF_AXI_BURST_INCR;

  hf_fifo #(
      .T    (hf_axi_ax_t),
      .Depth(ArDepth)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (ar_push),
      .push_data_i(ar_push_data),
      .full_o     (ar_full),
      .pop_i      (ar_pop),
      .pop_data_o (ar_o),
      .empty_o    (ar_empty),
      .count_o    (ar_count)
  );

  assign ar_valid_o = !ar_empty;

  // Count write request space
  assign wq_ok_o = wq_credit_q != '0;

  always_comb begin
    wq_credit_d = wq_credit_q;
    if (use_wq_i && !wq_pop) wq_credit_d = wq_credit_q - WqCntW'(1);
    else if (!use_wq_i && wq_pop) wq_credit_d = wq_credit_q + WqCntW'(1);
  end

  // Queue full writes for their data
  assign wq_push             = c_write_i;
  assign wq_push_data.wctx   = c_wctx_i;
  assign wq_push_data.entry  = c_desc_i.entry;
  assign wq_push_data.poison = c_desc_i.poison;
  assign wq_push_data.layout = c_layout_i;
  assign wq_push_data.line   = c_desc_i.line;

  hf_fifo #(
      .T    (wreq_t),
      .Depth(WqDepth)
  ) u_wq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (wq_push),
      .push_data_i(wq_push_data),
      .full_o     (wq_full),
      .pop_i      (wq_pop),
      .pop_data_o (wq_head),
      .empty_o    (wq_empty),
      .count_o    (wq_count)
  );

  // Hold write-backs until the encoder has a free cycle
  // Room is registered so that nothing is accepted during reset.
  always_comb begin
    wbk_count_d = wbk_count;
    if (wbk_take_i && !wbk_enter) wbk_count_d = wbk_count + WbkCntW'(1);
    else if (!wbk_take_i && wbk_enter) wbk_count_d = wbk_count - WbkCntW'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wbk_room_q <= 1'b0;
    else wbk_room_q <= wbk_count_d < WbkCntW'(WbkDepth);
  end

  assign wbk_room_o = wbk_room_q;

  hf_fifo #(
      .T    (hf_wbk_t),
      .Depth(WbkDepth)
  ) u_wbk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (wbk_take_i),
      .push_data_i(wbk_i),
      .full_o     (wbk_full),
      .pop_i      (wbk_enter),
      .pop_data_o (wbk_head),
      .empty_o    (wbk_empty),
      .count_o    (wbk_count)
  );

  assign wbk_wctx_o = wbk_head.wctx;

  // Share the encoder between fetched data and write-backs
  // Fetched data cannot wait, so a write-back takes a cycle with no data due,
  // and fetches pause while a write-back would otherwise find none.
  assign out_take = (aw_credit_q != '0) && (w_credit_q != '0);
  assign wbk_enter = !wbk_empty && !grant_pipe_q[ReadLatency-1] && out_take;
  assign suppress = !wbk_empty && (&grant_pipe_q);
  assign need_out = wbk_empty ? OutCntW'(1) : OutCntW'(2);

  assign wb_rd_req_o   = !wq_empty && !suppress && (aw_credit_q >= need_out) &&
                         (w_credit_q >= need_out);
  assign wb_rd_entry_o = wq_head.entry;
  assign grant = wb_rd_req_o && wb_rd_gnt_i;
  assign wq_pop = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) grant_pipe_q <= '0;
    else grant_pipe_q <= {grant_pipe_q[ReadLatency-2:0], grant};
  end

  hf_fifo #(
      .T    (wreq_t),
      .Depth(FetchDepth)
  ) u_fetch_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (grant),
      .push_data_i(wq_head),
      .full_o     (fetch_full),
      .pop_i      (wb_rd_valid_i),
      .pop_data_o (fetch_head),
      .empty_o    (fetch_empty),
      .count_o    (fetch_count)
  );

  // Encode
  always_comb begin
    enc_in_valid  = wb_rd_valid_i || wbk_enter;
    enc_in_data   = wbk_head.data;
    enc_in_poison = wbk_head.poison;
    enc_in_layout = wbk_layout_i;
    enc_in_meta   = '{wctx: wbk_head.wctx, line: wbk_line_i};
    if (wb_rd_valid_i) begin
      enc_in_data   = wb_rd_data_i;
      enc_in_poison = fetch_head.poison;
      enc_in_layout = fetch_head.layout;
      enc_in_meta   = '{wctx: fetch_head.wctx, line: fetch_head.line};
    end
  end

  // Inject the pattern into the stored bytes of the chosen device
  assign inj_match = inj_hit_i && enc_in_valid &&
                     enc_in_meta.line[HF_SUB_LINE_W-1-:HF_RANK_W] == inj_i.rank;
  assign inj_fired_o = inj_match && inj_i.dev < HF_DEV_W'(HF_DEVICES);

  always_comb begin
    for (int unsigned d = 0; d < HF_DEVICES; d++) begin
      enc_in_inject[HF_INJ_W*d+:HF_INJ_W] = (inj_match && inj_i.dev == HF_DEV_W'(d)) ?
                                            inj_i.pattern : '0;
    end
  end

  hf_ecc_enc #(
      .meta_t(enc_meta_t)
  ) u_enc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enc_in_valid),
      .in_data_i  (enc_in_data),
      .in_poison_i(enc_in_poison),
      .in_layout_i(enc_in_layout),
      .in_inject_i(enc_in_inject),
      .in_meta_i  (enc_in_meta),
      .out_valid_o(enc_out_valid),
      .out_data_o (enc_out_data),
      .out_user_o (enc_out_user),
      .out_meta_o (enc_out_meta)
  );

  // Count output space from fetch grant to the AXI handshake
  assign aw_pop = aw_valid_o && aw_ready_i;
  assign w_pop  = w_valid_o && w_ready_i;

  always_comb begin
    logic [OutCntW-1:0] taken;
    taken       = OutCntW'(grant) + OutCntW'(wbk_enter);
    aw_credit_d = aw_credit_q - taken + OutCntW'(aw_pop);
    w_credit_d  = w_credit_q - taken + OutCntW'(w_pop);
  end

  // Queue write commands and data
  assign aw_push_data.id    = {2'b0, enc_out_meta.wctx};
  assign aw_push_data.addr  = {enc_out_meta.line, 6'b0};
  assign aw_push_data.len   = '0;
  assign aw_push_data.size  = HF_AXI_SIZE_64B;
  assign aw_push_data.burst = HF_AXI_BURST_INCR;

  hf_fifo #(
      .T    (hf_axi_ax_t),
      .Depth(OutDepth)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (enc_out_valid),
      .push_data_i(aw_push_data),
      .full_o     (aw_full),
      .pop_i      (aw_pop),
      .pop_data_o (aw_o),
      .empty_o    (aw_empty),
      .count_o    (aw_count)
  );

  // Data and check bytes are queued apart to keep each array small
  hf_fifo #(
      .T    (logic [HF_DATA_W-1:0]),
      .Depth(OutDepth)
  ) u_wd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (enc_out_valid),
      .push_data_i(enc_out_data),
      .full_o     (wd_full),
      .pop_i      (w_pop),
      .pop_data_o (wd_head),
      .empty_o    (wd_empty),
      .count_o    (wd_count)
  );

  hf_fifo #(
      .T    (logic [HF_CHECK_W-1:0]),
      .Depth(OutDepth)
  ) u_wu_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (enc_out_valid),
      .push_data_i(enc_out_user),
      .full_o     (wu_full),
      .pop_i      (w_pop),
      .pop_data_o (wu_head),
      .empty_o    (wu_empty),
      .count_o    (wu_count)
  );

  assign aw_valid_o = !aw_empty;
  assign w_valid_o  = !wd_empty;
  assign w_o.data   = wd_head;
  assign w_o.strb   = '1;
  assign w_o.user   = wu_head;
  assign w_o.last   = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_credit_q <= ArCntW'(ArDepth);
      wq_credit_q <= WqCntW'(WqDepth);
      aw_credit_q <= OutCntW'(OutDepth);
      w_credit_q  <= OutCntW'(OutDepth);
    end else begin
      ar_credit_q <= ar_credit_d;
      wq_credit_q <= wq_credit_d;
      aw_credit_q <= aw_credit_d;
      w_credit_q  <= w_credit_d;
    end
  end

`ifndef SYNTHESIS
  // Space accounting
  a_ar_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, ar_credit_q} + (ArCntW + 1)'(ar_count) <= (ArCntW + 1)'(ArDepth));
  a_wq_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, wq_credit_q} + (WqCntW + 1)'(wq_count) <= (WqCntW + 1)'(WqDepth));
  a_aw_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, aw_credit_q} + (OutCntW + 1)'(aw_count) <= (OutCntW + 1)'(OutDepth));
  a_w_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, w_credit_q} + (OutCntW + 1)'(wd_count) <= (OutCntW + 1)'(OutDepth));
  a_use_ar_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) use_ar_i |-> ar_ok_o);
  a_use_wq_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) use_wq_i |-> wq_ok_o);
  a_ar_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_push |-> !ar_full);
  a_wq_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_push |-> !wq_full);
  a_wbk_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbk_take_i |-> !wbk_full);
  a_fetch_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> !fetch_full);
  a_out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_out_valid |-> !aw_full && !wd_full && !wu_full);
  a_w_halves_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_count == wu_count && wd_empty == wu_empty);

  // Write buffer data arrives a fixed time after the grant
  a_fetch_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_rd_valid_i == grant_pipe_q[ReadLatency-1]);
  a_fetch_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_rd_valid_i |-> !fetch_empty);
  a_fetch_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_count <= FetchCntW'(ReadLatency));
  a_encoder_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wb_rd_valid_i && wbk_enter));
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({c_read_i, c_write_i, c_rmw_i}));

  // Valid holds with a stable payload until ready
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
`endif

endmodule
