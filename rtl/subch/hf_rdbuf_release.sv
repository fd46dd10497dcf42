// Read return release and response

module hf_rdbuf_release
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

    // Final slots in arrival order
    input logic   release_valid_i,
    input order_t release_i,

    // Host completions, and each one that leaves for its host
    input  logic                 cpl_valid_i,
    input  logic [HF_HOST_W-1:0] cpl_host_i,
    input  cpl_t                 cpl_i,
    output logic                 cpl_sent_valid_o,
    output logic [HF_HOST_W-1:0] cpl_sent_host_o,

    // Heads removed from the queues of retiring hosts
    input  logic                        disc_valid_i,
    // Only the host, entry, tag and kind of a removed head are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_desc_t                    disc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [Cfg.NumHosts-1:0] disc_ready_o,
    input  logic     [Cfg.NumHosts-1:0] host_retire_i,

    // Entries of removed heads, freed at once
    output logic                  drop_valid_o,
    output logic [HF_ENTRY_W-1:0] drop_entry_o,
    output logic [ HF_HOST_W-1:0] drop_host_o,

    // Slot read port
    output logic                        slot_re_o,
    output logic        [HF_RCTX_W-1:0] slot_raddr_o,
    input  slot_word_t                  slot_rdata_i,
    input  hf_line_st_e                 slot_state_i,
    input  logic                        slot_failed_only_i,

    // Response switch
    output logic        [Cfg.NumHosts-1:0] sw_req_o,
    input  logic                           sw_gnt_valid_i,
    input  logic        [   HF_HOST_W-1:0] sw_gnt_host_i,
    output logic                           sw_rsp_valid_o,
    output hf_int_rsp_t                    sw_rsp_o,

    // Merge path
    output logic         rmw_valid_o,
    output hf_rmw_item_t rmw_o,
    output logic         rmw_failed_only_o,
    input  logic         rmw_ready_i
);

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned HostIdxW = (NumHosts > 1) ? $clog2(NumHosts) : 1;
  localparam int unsigned ReadyDepth = hf_rd_ctx_host_max(Cfg);
  localparam int unsigned CplQueueDepth = hf_wr_ctx_host_max(Cfg);
  localparam int unsigned MergeDepth = Cfg.RdCtx;
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned ReadyCountW = $clog2(ReadyDepth + 1);
  localparam int unsigned CplCountW = $clog2(CplQueueDepth + 1);
  localparam int unsigned MergeCountW = $clog2(MergeDepth + 1);
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam int unsigned DiscDepth = 2;
  localparam int unsigned DiscCountW = $clog2(DiscDepth + 1);

  // Merge item with the corrector's failed-group flag
  typedef struct packed {
    hf_rmw_item_t item;
    logic         failed_only;
  } merge_item_t;

  typedef struct packed {
    logic                  write;
    logic [HF_TAG_W-1:0]   tag;
    logic [HF_GEN_W-1:0]   gen;
    logic [HF_ENTRY_W-1:0] entry;
  } disc_t;

  // Per-host ready lists and completion queues
  logic [NumHosts-1:0] ready_push;
  logic [NumHosts-1:0] ready_pop;
  logic [NumHosts-1:0] ready_full;
  logic [NumHosts-1:0] ready_empty;
  logic [NumHosts-1:0][HF_RCTX_W-1:0] ready_head;
  logic [NumHosts-1:0][ReadyCountW-1:0] ready_count;
  logic [NumHosts-1:0] ready_next;

  logic [NumHosts-1:0] cpl_push;
  logic [NumHosts-1:0] cpl_pop;
  logic [NumHosts-1:0] cpl_full;
  logic [NumHosts-1:0] cpl_empty;
  cpl_t [NumHosts-1:0] cpl_head;
  logic [NumHosts-1:0][CplCountW-1:0] cpl_count;
  logic [NumHosts-1:0] cpl_next;

  logic [NumHosts-1:0] disc_push;
  logic [NumHosts-1:0] disc_pop;
  logic [NumHosts-1:0] disc_full;
  logic [NumHosts-1:0] disc_empty;
  disc_t [NumHosts-1:0] disc_head;
  logic [NumHosts-1:0][DiscCountW-1:0] disc_count;
  logic [NumHosts-1:0] disc_next;
  disc_t disc_push_data;

  // Merge queue and skid buffer
  logic merge_push;
  logic merge_pop;
  logic merge_full;
  logic merge_empty;
  logic [HF_RCTX_W-1:0] merge_head;
  logic [MergeCountW-1:0] merge_count;
  logic merge_next;
  logic merge_go;
  logic merge_hold_d;
  logic merge_hold_q;
  logic skid_push;
  logic skid_full;
  logic skid_empty;
  logic [SkidCountW-1:0] skid_count;
  merge_item_t skid_push_data;
  merge_item_t skid_head;

  // Grant stage
  logic [NumHosts-1:0] gnt_onehot;
  logic gnt_pick_cpl;
  logic gnt_pick_disc;
  logic [HF_RCTX_W-1:0] gnt_slot;
  cpl_t gnt_cpl;
  disc_t gnt_disc;
  logic [NumHosts-1:0] prefer_cpl_q;
  logic [NumHosts-1:0] sw_req_q;

  // Slot read stage
  logic s1_valid_q;
  logic s1_cpl_q;
  logic s1_disc_q;
  logic [HF_HOST_W-1:0] s1_host_q;
  logic [HF_RCTX_W-1:0] s1_slot_q;
  cpl_t s1_cpl_data_q;
  disc_t s1_disc_data_q;
  logic s1_read;

  // Response stage
  logic s2_valid_q;
  logic s2_cpl_q;
  logic s2_disc_q;
  logic s2_disc_write_q;
  logic s2_merge_q;
  logic [HF_HOST_W-1:0] s2_host_q;
  hf_line_st_e s2_state_q;
  logic s2_failed_only_q;
  logic [HF_TAG_W-1:0] s2_tag_q;
  logic [HF_GEN_W-1:0] s2_gen_q;
  logic [HF_ENTRY_W-1:0] s2_entry_q;
  logic s2_mem_err_q;

  // Removed heads reported to the tracker
  logic drop_valid_q;
  logic [HF_ENTRY_W-1:0] drop_entry_q;
  logic [HF_HOST_W-1:0] drop_host_q;

  // Send each released slot to its host or to the merge queue
  assign merge_push = release_valid_i && release_i.merge;

  for (genvar h = 0; h < NumHosts; h++) begin : gen_host
    assign ready_push[h] = release_valid_i && !release_i.merge && release_i.host == HF_HOST_W'(h);

    hf_fifo #(
        .T    (logic [HF_RCTX_W-1:0]),
        .Depth(ReadyDepth)
    ) u_ready (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (ready_push[h]),
        .push_data_i(release_i.slot),
        .full_o     (ready_full[h]),
        .pop_i      (ready_pop[h]),
        .pop_data_o (ready_head[h]),
        .empty_o    (ready_empty[h]),
        .count_o    (ready_count[h])
    );

    assign cpl_push[h] = cpl_valid_i && cpl_host_i == HF_HOST_W'(h);

    hf_fifo #(
        .T    (cpl_t),
        .Depth(CplQueueDepth)
    ) u_cpl (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (cpl_push[h]),
        .push_data_i(cpl_i),
        .full_o     (cpl_full[h]),
        .pop_i      (cpl_pop[h]),
        .pop_data_o (cpl_head[h]),
        .empty_o    (cpl_empty[h]),
        .count_o    (cpl_count[h])
    );

    assign disc_push[h] = disc_valid_i && disc_i.host == HF_HOST_W'(h);
    assign disc_ready_o[h] = !disc_full[h];

    hf_fifo #(
        .T    (disc_t),
        .Depth(DiscDepth)
    ) u_disc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (disc_push[h]),
        .push_data_i(disc_push_data),
        .full_o     (disc_full[h]),
        .pop_i      (disc_pop[h]),
        .pop_data_o (disc_head[h]),
        .empty_o    (disc_empty[h]),
        .count_o    (disc_count[h])
    );

    // Look ahead one cycle so that a host is never granted more than it holds
    assign ready_next[h] = ready_push[h] || ready_count[h] > ReadyCountW'(1) ||
                           (!ready_empty[h] && !ready_pop[h]);
    assign cpl_next[h] = cpl_push[h] || cpl_count[h] > CplCountW'(1) ||
                         (!cpl_empty[h] && !cpl_pop[h]);
    assign disc_next[h] = disc_push[h] || disc_count[h] > DiscCountW'(1) ||
                          (!disc_empty[h] && !disc_pop[h]);
  end

  // Keep the entry of a removed head, which goes to its port as a response
  always_comb begin
    disc_push_data       = '0;
    disc_push_data.write = disc_i.opcode != HF_OP_RD;
    disc_push_data.tag   = disc_i.tag;
    disc_push_data.gen   = disc_i.gen;
    disc_push_data.entry = disc_i.entry;
  end

  // Free the entry of a removed head now, since it never reaches memory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drop_valid_q <= 1'b0;
    else drop_valid_q <= disc_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (disc_valid_i) begin
      drop_entry_q <= disc_i.entry;
      drop_host_q  <= disc_i.host;
    end
  end

  assign drop_valid_o = drop_valid_q;
  assign drop_entry_o = drop_entry_q;
  assign drop_host_o  = drop_host_q;

  // Grant stage

  // Pick a removed head first, then the read or the completion of the
  // granted host, alternating
  always_comb begin
    gnt_onehot    = '0;
    gnt_pick_cpl  = 1'b0;
    gnt_pick_disc = 1'b0;
    gnt_slot      = '0;
    gnt_cpl       = '0;
    gnt_disc      = '0;
    for (int unsigned h = 0; h < NumHosts; h++) begin
      if (sw_gnt_valid_i && sw_gnt_host_i == HF_HOST_W'(h)) begin
        gnt_onehot[h] = 1'b1;
        gnt_pick_disc = !disc_empty[h];
        gnt_pick_cpl  = disc_empty[h] && !cpl_empty[h] && (ready_empty[h] || prefer_cpl_q[h]);
        gnt_slot      = ready_head[h];
        gnt_cpl       = cpl_head[h];
        gnt_disc      = disc_head[h];
      end
    end
  end

  assign ready_pop = gnt_onehot & {NumHosts{!gnt_pick_cpl && !gnt_pick_disc}};
  assign cpl_pop   = gnt_onehot & {NumHosts{gnt_pick_cpl}};
  assign disc_pop  = gnt_onehot & {NumHosts{gnt_pick_disc}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_cpl_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHosts; h++) begin
        if (gnt_onehot[h] && !gnt_pick_disc && !ready_empty[h] && !cpl_empty[h]) begin
          prefer_cpl_q[h] <= !gnt_pick_cpl;
        end
      end
    end
  end

  // Keep the port free for the merge one cycle in two while it has work
  assign merge_next   = merge_push || merge_count > MergeCountW'(1) || (!merge_empty && !merge_pop);
  assign merge_hold_d = merge_next && !skid_full && !merge_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_hold_q <= 1'b0;
      sw_req_q     <= '0;
    end else begin
      merge_hold_q <= merge_hold_d;
      sw_req_q     <= (ready_next | cpl_next | disc_next) & {NumHosts{!merge_hold_d}};
    end
  end

  assign sw_req_o = sw_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= sw_gnt_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (sw_gnt_valid_i) begin
      s1_cpl_q       <= gnt_pick_cpl;
      s1_disc_q      <= gnt_pick_disc;
      s1_host_q      <= sw_gnt_host_i;
      s1_slot_q      <= gnt_slot;
      s1_cpl_data_q  <= gnt_cpl;
      s1_disc_data_q <= gnt_disc;
    end
  end

  // Slot read stage

  // Share the read port, a granted response first
  assign s1_read = s1_valid_q && !s1_cpl_q && !s1_disc_q;
  assign merge_go = !s1_valid_q && !merge_empty &&
                    (skid_count + SkidCountW'(s2_merge_q)) < SkidCountW'(SkidDepth);
  assign merge_pop = merge_go;
  assign slot_re_o = s1_read || merge_go;
  assign slot_raddr_o = s1_valid_q ? s1_slot_q : merge_head;

  // Queue merge slots in release order
  hf_fifo #(
      .T    (logic [HF_RCTX_W-1:0]),
      .Depth(MergeDepth)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (merge_push),
      .push_data_i(release_i.slot),
      .full_o     (merge_full),
      .pop_i      (merge_pop),
      .pop_data_o (merge_head),
      .empty_o    (merge_empty),
      .count_o    (merge_count)
  );

  // Report each completion as it goes out, for the scheduler's count of the host
  assign cpl_sent_valid_o = s1_valid_q && s1_cpl_q;
  assign cpl_sent_host_o  = s1_host_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_merge_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_merge_q <= merge_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_re_o) begin
      s2_state_q       <= slot_state_i;
      s2_failed_only_q <= slot_failed_only_i;
    end
    if (s1_valid_q) begin
      s2_cpl_q        <= s1_cpl_q;
      s2_disc_q       <= s1_disc_q;
      s2_disc_write_q <= s1_disc_data_q.write;
      s2_host_q       <= s1_host_q;
      s2_tag_q        <= s1_disc_q ? s1_disc_data_q.tag : s1_cpl_data_q.tag;
      s2_gen_q        <= s1_disc_q ? s1_disc_data_q.gen : s1_cpl_data_q.gen;
      s2_entry_q      <= s1_disc_q ? s1_disc_data_q.entry : s1_cpl_data_q.entry;
      s2_mem_err_q    <= s1_cpl_data_q.mem_err;
    end
  end

  // Response stage

  // Form the response from the slot word, the completion or the removed head
  always_comb begin
    sw_rsp_o = '0;
    sw_rsp_o.host = s2_host_q;
    if (s2_disc_q) begin
      sw_rsp_o.kind  = s2_disc_write_q ? HF_RSP_CPL : HF_RSP_DATA;
      sw_rsp_o.tag   = s2_tag_q;
      sw_rsp_o.gen   = s2_gen_q;
      sw_rsp_o.entry = s2_entry_q;
    end else if (s2_cpl_q) begin
      sw_rsp_o.kind   = HF_RSP_CPL;
      sw_rsp_o.tag    = s2_tag_q;
      sw_rsp_o.gen    = s2_gen_q;
      sw_rsp_o.entry  = s2_entry_q;
      sw_rsp_o.status = s2_mem_err_q ? HF_ST_MEM_ERR : HF_ST_OK;
    end else begin
      sw_rsp_o.kind   = HF_RSP_DATA;
      sw_rsp_o.tag    = slot_rdata_i.meta.tag;
      sw_rsp_o.gen    = slot_rdata_i.meta.gen;
      sw_rsp_o.entry  = slot_rdata_i.meta.entry;
      sw_rsp_o.status = HF_ST_OK;
      sw_rsp_o.poison = s2_state_q inside {HF_LINE_POISON, HF_LINE_UNCORR};
      sw_rsp_o.data   = slot_rdata_i.data;
    end
  end

  assign sw_rsp_valid_o = s2_valid_q;

  // Hold merge items until the merge unit takes them
  assign skid_push = s2_merge_q;
  assign skid_push_data.item.meta = slot_rdata_i.meta;
  assign skid_push_data.item.state = s2_state_q;
  assign skid_push_data.item.data = slot_rdata_i.data;
  assign skid_push_data.failed_only = s2_failed_only_q;

  hf_fifo #(
      .T    (merge_item_t),
      .Depth(SkidDepth)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (skid_push),
      .push_data_i(skid_push_data),
      .full_o     (skid_full),
      .pop_i      (rmw_valid_o && rmw_ready_i),
      .pop_data_o (skid_head),
      .empty_o    (skid_empty),
      .count_o    (skid_count)
  );

  assign rmw_valid_o = !skid_empty;
  assign rmw_o = skid_head.item;
  assign rmw_failed_only_o = skid_head.failed_only;

`ifndef SYNTHESIS
  // Ready reads hold busy read contexts of their host, and queued completions
  // are among the writes that the scheduler counts as owed to the host, both
  // held to the queue depth, so the queues never fill
  a_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_push & ready_full) == '0);
  a_cpl_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cpl_push & cpl_full) == '0);
  a_merge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_push |-> !merge_full);

  // Every merge slot belongs to a sequence that holds a write context until its write-back
  // has left the merge unit, so the queue holds at most WrCtx slots and never fills
  a_merge_wctx_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(merge_count) <= Cfg.WrCtx);
  a_merge_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !merge_full);
  a_skid_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_push |-> !skid_full);

  // Grants only for requesting hosts, response two cycles later
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sw_gnt_valid_i |-> gnt_onehot != '0 && (gnt_onehot & ~sw_req_o) == '0);
  a_gnt_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sw_gnt_valid_i |-> (ready_pop | cpl_pop | disc_pop) != '0 &&
                                      ((ready_pop & ready_empty) | (cpl_pop & cpl_empty) |
                                       (disc_pop & disc_empty)) == '0);

  // Removed heads come only from retiring hosts and fit their queue
  a_disc_retiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disc_valid_i
                   |-> 32'(disc_i.host) < NumHosts && host_retire_i[HostIdxW'(disc_i.host)]);
  a_disc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (disc_push & disc_full) == '0);
  a_drop_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drop_valid_o |-> 32'(drop_host_o) < NumHosts);
  a_cpl_sent_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cpl_sent_valid_o |-> 32'(cpl_sent_host_o) < NumHosts);
  a_disc_for_retiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (~disc_empty & ~host_retire_i) == '0);
  a_rsp_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_gnt_valid_i |-> ##2 sw_rsp_valid_o);
  a_rsp_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_rsp_valid_o |-> $past(
      sw_gnt_valid_i, 2
  ));
  a_merge_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_hold_q |-> sw_req_o == '0);

  // One use of the slot read port per cycle
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s1_read && merge_go));

  // Merge handshake holds its item
  a_rmw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rmw_valid_o && !rmw_ready_i |=> rmw_valid_o && $stable(
      rmw_o
  ));
`endif

endmodule
