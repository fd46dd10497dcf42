// Same-line order harness

module hf_fv_order
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Check stage as the arbiter loads it
    input logic       b_valid_i,
    input logic       b_squash_i,
    input logic       b_host_i,
    input logic [1:0] b_op_i,
    input logic       b_line_i,
    input logic       b_bg_i,
    input logic       b_spare_i,
    input logic       b_demand_i,

    // Removed heads, output space and retirement choices
    input logic [1:0] drop_i,
    input logic       ar_ok_i,
    input logic       wq_ok_i,
    input logic       rd_unmatch_pick_i,
    input logic [1:0] rd_unmatch_id_i,
    input logic       rd_free_pick_i,
    input logic [1:0] rd_free_id_i,
    input logic       wr_unmatch_pick_i,
    input logic [1:0] wr_unmatch_id_i,
    input logic       wr_free_pick_i,
    input logic [1:0] wr_free_id_i,
    input logic       wr_bg_unmatch_pick_i,
    input logic [1:0] wr_bg_unmatch_id_i,
    input logic       wr_held_pick_i,
    input logic [1:0] wr_held_id_i,
    input logic       cpl_sent_pick_i,
    input logic       cpl_sent_host_i,
    input logic       bg_drop_room_i,

    // Hosts open to the response switch, free
    input logic [1:0] host_open_i
);

  localparam hf_cfg_t CfgOrder = '{
      NumHosts: 2,
      NumSubch: 1,
      IngressDepth: 4,
      RspCreditMax: 4,
      ErrRspDepth: 2,
      TrkEntries: 16,
      TrkBanks: 2,
      TrkReserved: 1,
      TrkHostMax: 8,
      HostQDepth: 3,
      RdCtx: 3,
      WrCtx: 3,
      RdCtxHostCap: 2,
      WrCtxHostCap: 2,
      RdCtxRsv: 1,
      WrCtxRsv: 1,
      PendingDepth: 1,
      CplDepth: 4,
      TimeoutPrescale: 16,
      TimeoutTicks: 15,
      EventDepth: 4,
      PoisonDepth: 4,
      SpareInFlight: 1,
      ScrubEn: 1'b1,
      SparingEn: 1'b1,
      ExtentMgrEn: 1'b0,
      KeyIds: HF_CFG_DEFAULT.KeyIds,
      EncryptEn: 1'b0
  };
  localparam hf_cfg_t Cfg = CfgOrder;
  localparam int unsigned RdCtx = Cfg.RdCtx;
  localparam int unsigned WrCtx = Cfg.WrCtx;
  localparam int unsigned RdIdxW = $clog2(RdCtx);
  localparam int unsigned WrIdxW = $clog2(WrCtx);

  // Context states seen from the ports
  typedef enum logic [1:0] {
    CtxIdle,
    CtxMatching,
    CtxUnmatched
  } ctx_state_e;

  hf_rt_cfg_t rt_cfg;
  hf_desc_t b_desc;
  logic [HF_HOST_W-1:0] b_host;

  logic issue;
  logic alloc_rd;
  logic alloc_wr;
  logic alloc_bg;
  logic [1:0] parked;
  logic [1:0] hold;
  logic [1:0] pop;
  logic c_valid;
  logic c_read;
  logic c_write;
  logic c_rmw;
  logic c_bg;
  hf_kind_e c_kind;
  logic [HF_HOST_W-1:0] c_host;
  hf_desc_t c_desc;
  logic [HF_RCTX_W-1:0] c_rctx;
  logic [HF_WCTX_W-1:0] c_wctx;
  hf_layout_t c_layout;
  hf_layout_t c_wr_layout;

  logic [HF_RCTX_W-1:0] rd_free_idx;
  logic [HF_WCTX_W-1:0] wr_free_idx;
  logic [1:0] rd_ok;
  logic [1:0] wr_ok;
  logic [1:0] rd_cap_ok;
  logic [1:0] wr_cap_ok;
  logic bg_ok;
  logic [RdCtx-1:0][HF_SUB_LINE_W-1:0] rd_line;
  logic [RdCtx-1:0] rd_match;
  logic [RdCtx-1:0] rd_lock;
  logic [WrCtx-1:0][HF_SUB_LINE_W-1:0] wr_line;
  logic [WrCtx-1:0] wr_match;
  logic [WrCtx-1:0] wr_held;

  logic rec_rd;
  logic rec_wr;
  logic bg_issue;
  logic bg_drop;
  logic bg_parked;
  hf_kind_e b_kind;
  logic wctx_bg_unmatch_valid;
  logic wctx_held_valid;
  logic rctx_unmatch_valid;
  logic rctx_free_valid;
  logic wctx_unmatch_valid;
  logic wctx_free_valid;
  logic cpl_sent_valid;

  // Reference state of every context
  ctx_state_e [RdCtx-1:0] rd_state_q;
  logic [RdCtx-1:0] rd_line_q;
  logic [RdCtx-1:0] rd_lock_q;
  ctx_state_e [WrCtx-1:0] wr_state_q;
  logic [WrCtx-1:0] wr_line_q;
  logic [WrCtx-1:0] wr_bg_q;
  logic [WrCtx-1:0] wr_host_q;

  // Completions of freed host writes that have not left, per host
  logic [1:0][1:0] cpl_wait_q;

  // Background request held by the arbiter until it issues or is dropped
  logic bg_wait_q;
  logic bg_line_q;
  logic bg_spare_q;
  logic bg_demand_q;
  logic last_bg_q;

  // Arbiter history
  logic last_live_q;
  logic last_issue_q;
  logic last_host_q;

  // Start in reset, then leave it for good
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Fix the settings, no failed device
  always_comb begin
    rt_cfg = '0;
    rt_cfg.rd_ctx_cap = (HF_RCTX_W + 1)'(Cfg.RdCtxHostCap);
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(Cfg.WrCtxHostCap);
  end

  // Form the descriptor on two lines
  always_comb begin
    b_desc = '0;
    b_desc.opcode = (b_op_i == 2'd1) ? HF_OP_WR : (b_op_i == 2'd2) ? HF_OP_WR_PTL : HF_OP_RD;
    b_desc.host = HF_HOST_W'(b_host_i);
    b_desc.line = HF_SUB_LINE_W'(b_line_i);
    b_host = HF_HOST_W'(b_host_i);
    if (b_bg_i) begin
      b_desc.opcode = HF_OP_WR_PTL;
      b_desc.host   = '0;
    end
    b_kind = b_spare_i ? HF_KIND_SPARE : HF_KIND_SCRUB;
  end

  // Hold the arbiter's rules: a parked host is not offered, the entry behind
  // a head that failed its check is squashed, and only idle heads are removed
  always_comb begin
    if (b_valid_i && !b_squash_i) assume (!parked[b_host_i]);
    if (!b_valid_i) assume (!b_squash_i);
    if (b_valid_i && last_live_q && !last_issue_q && b_host_i == last_host_q) assume (b_squash_i);
    assume (drop_i != 2'b11);
    assume ((drop_i & hold) == '0);
    if (b_bg_i) begin
      assume (b_valid_i && !b_squash_i && !bg_parked && !last_bg_q);
      if (bg_wait_q) begin
        assume (b_line_i == bg_line_q && b_spare_i == bg_spare_q);
        assume (b_demand_i == bg_demand_q);
      end
    end
  end

  // Follow the background request from its first offer to its issue or drop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_wait_q <= 1'b0;
      last_bg_q <= 1'b0;
    end else begin
      last_bg_q <= b_bg_i;
      if (b_bg_i) begin
        bg_wait_q   <= !(bg_issue || bg_drop);
        bg_line_q   <= b_line_i;
        bg_spare_q  <= b_spare_i;
        bg_demand_q <= b_demand_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_live_q  <= 1'b0;
      last_issue_q <= 1'b0;
      last_host_q  <= 1'b0;
    end else begin
      last_live_q  <= b_valid_i && !b_squash_i;
      last_issue_q <= issue;
      last_host_q  <= b_host_i;
    end
  end

  hf_sched_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rank_i        ('0),
      .b_valid_i     (b_valid_i),
      .b_wbk_i       (1'b0),
      .b_bg_i        (b_bg_i),
      .b_kind_i      (b_kind),
      .b_demand_i    (b_demand_i),
      .b_squash_i    (b_squash_i),
      .b_host_i      (b_host),
      .b_desc_i      (b_desc),
      .rd_line_i     (rd_line),
      .rd_match_i    (rd_match),
      .rd_lock_i     (rd_lock),
      .wr_line_i     (wr_line),
      .wr_match_i    (wr_match),
      .wr_held_i     (wr_held),
      .rd_free_idx_i (rd_free_idx),
      .wr_free_idx_i (wr_free_idx),
      .rd_ok_i       (rd_ok),
      .wr_ok_i       (wr_ok),
      .rd_cap_ok_i   (rd_cap_ok),
      .wr_cap_ok_i   (wr_cap_ok),
      .ar_ok_i       (ar_ok_i),
      .wq_ok_i       (wq_ok_i),
      .bg_ok_i       (bg_ok),
      .issue_o       (issue),
      .bg_issue_o    (bg_issue),
      .bg_drop_o     (bg_drop),
      .bg_drop_room_i(bg_drop_room_i),
      .alloc_bg_o    (alloc_bg),
      .bg_parked_o   (bg_parked),
      .pop_o         (pop),
      .alloc_rd_o    (alloc_rd),
      .alloc_wr_o    (alloc_wr),
      .use_ar_o      (),
      .use_wq_o      (),
      .parked_o      (parked),
      .hold_o        (hold),
      .drop_i        (drop_i),
      .c_valid_o     (c_valid),
      .c_read_o      (c_read),
      .c_write_o     (c_write),
      .c_rmw_o       (c_rmw),
      .c_bg_o        (c_bg),
      .c_kind_o      (c_kind),
      .c_demand_o    (),
      .c_host_o      (c_host),
      .c_desc_o      (c_desc),
      .c_rctx_o      (c_rctx),
      .c_wctx_o      (c_wctx),
      .c_layout_o    (c_layout),
      .c_wr_layout_o (c_wr_layout)
  );

  assign rec_rd = c_read || c_rmw;
  assign rec_wr = c_write || c_rmw;

  hf_sched_ctx #(
      .Cfg(Cfg)
  ) u_ctx (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .rt_cfg_i               (rt_cfg),
      .host_open_i            (host_open_i),
      .alloc_rd_i             (alloc_rd),
      .alloc_wr_i             (alloc_wr),
      .alloc_bg_i             (alloc_bg),
      .alloc_host_i           (b_host),
      .rd_free_idx_o          (rd_free_idx),
      .wr_free_idx_o          (wr_free_idx),
      .rd_ok_o                (rd_ok),
      .wr_ok_o                (wr_ok),
      .rd_cap_ok_o            (rd_cap_ok),
      .wr_cap_ok_o            (wr_cap_ok),
      .bg_ok_o                (bg_ok),
      .rec_rd_i               (rec_rd),
      .rec_rd_lock_i          (c_rmw),
      .rec_wr_i               (rec_wr),
      .rec_bg_i               (c_bg),
      .rec_rctx_i             (c_rctx),
      .rec_wctx_i             (c_wctx),
      .rec_line_i             (c_desc.line),
      .rec_layout_i           (c_wr_layout),
      .rec_host_i             (c_host),
      .rctx_unmatch_valid_i   (rctx_unmatch_valid),
      .rctx_unmatch_id_i      (HF_RCTX_W'(rd_unmatch_id_i)),
      .rctx_free_valid_i      (rctx_free_valid),
      .rctx_free_id_i         (HF_RCTX_W'(rd_free_id_i)),
      .wctx_unmatch_valid_i   (wctx_unmatch_valid),
      .wctx_unmatch_id_i      (HF_WCTX_W'(wr_unmatch_id_i)),
      .wctx_bg_unmatch_valid_i(wctx_bg_unmatch_valid),
      .wctx_bg_unmatch_id_i   (HF_WCTX_W'(wr_bg_unmatch_id_i)),
      .wctx_held_valid_i      (wctx_held_valid),
      .wctx_held_id_i         (HF_WCTX_W'(wr_held_id_i)),
      .wctx_free_valid_i      (wctx_free_valid),
      .wctx_free_id_i         (HF_WCTX_W'(wr_free_id_i)),
      .cpl_sent_valid_i       (cpl_sent_valid),
      .cpl_sent_host_i        (HF_HOST_W'(cpl_sent_host_i)),
      .rd_line_o              (rd_line),
      .rd_match_o             (rd_match),
      .rd_lock_o              (rd_lock),
      .wr_line_o              (wr_line),
      .wr_match_o             (wr_match),
      .wr_held_o              (wr_held),
      .wbk_wctx_i             ('0),
      .wbk_line_o             (),
      .wbk_layout_o           ()
  );

  // Release a context only after its record, unmatch before free
  // A lock is never marked held in the cycle that releases it, because the
  // sparing engine unlocks a line only after its B has marked it.
  assign rctx_unmatch_valid = rd_unmatch_pick_i && 32'(rd_unmatch_id_i) < RdCtx &&
                              rd_state_q[rd_unmatch_id_i] == CtxMatching;
  assign rctx_free_valid = rd_free_pick_i && 32'(rd_free_id_i) < RdCtx &&
                           rd_state_q[rd_free_id_i] == CtxUnmatched;
  assign wctx_unmatch_valid = wr_unmatch_pick_i && 32'(wr_unmatch_id_i) < WrCtx &&
                              wr_state_q[wr_unmatch_id_i] == CtxMatching &&
                              !wr_bg_q[wr_unmatch_id_i];
  assign wctx_bg_unmatch_valid = wr_bg_unmatch_pick_i && 32'(wr_bg_unmatch_id_i) < WrCtx &&
                                 wr_state_q[wr_bg_unmatch_id_i] == CtxMatching &&
                                 wr_bg_q[wr_bg_unmatch_id_i] &&
                                 !(wctx_unmatch_valid && wr_unmatch_id_i == wr_bg_unmatch_id_i);
  assign wctx_held_valid = wr_held_pick_i && 32'(wr_held_id_i) < WrCtx &&
                           wr_state_q[wr_held_id_i] == CtxMatching &&
                           wr_bg_q[wr_held_id_i] &&
                           !(wctx_bg_unmatch_valid && wr_bg_unmatch_id_i == wr_held_id_i);
  assign wctx_free_valid = wr_free_pick_i && 32'(wr_free_id_i) < WrCtx &&
                           wr_state_q[wr_free_id_i] == CtxUnmatched;

  // Send a completion only once its host write is freed, one cycle after at the earliest
  assign cpl_sent_valid = cpl_sent_pick_i && cpl_wait_q[cpl_sent_host_i] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_wait_q <= '0;
    end else begin
      for (int unsigned host = 0; host < 2; host++) begin
        logic add;
        logic take;
        add  = wctx_free_valid && !wr_bg_q[wr_free_id_i] && wr_host_q[wr_free_id_i] == 1'(host);
        take = cpl_sent_valid && cpl_sent_host_i == 1'(host);
        if (add && !take) cpl_wait_q[host] <= cpl_wait_q[host] + 2'd1;
        else if (!add && take) cpl_wait_q[host] <= cpl_wait_q[host] - 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= {RdCtx{CtxIdle}};
      wr_state_q <= {WrCtx{CtxIdle}};
    end else begin
      if (rctx_free_valid) rd_state_q[rd_free_id_i] <= CtxIdle;
      if (rctx_unmatch_valid) rd_state_q[rd_unmatch_id_i] <= CtxUnmatched;
      if (rec_rd) rd_state_q[c_rctx[RdIdxW-1:0]] <= CtxMatching;
      if (wctx_free_valid) wr_state_q[wr_free_id_i] <= CtxIdle;
      if (wctx_unmatch_valid) wr_state_q[wr_unmatch_id_i] <= CtxUnmatched;
      if (wctx_bg_unmatch_valid) wr_state_q[wr_bg_unmatch_id_i] <= CtxUnmatched;
      if (rec_wr) wr_state_q[c_wctx[WrIdxW-1:0]] <= CtxMatching;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_rd) begin
      rd_line_q[c_rctx[RdIdxW-1:0]] <= c_desc.line[0];
      rd_lock_q[c_rctx[RdIdxW-1:0]] <= c_rmw;
    end
    if (rec_wr) begin
      wr_line_q[c_wctx[WrIdxW-1:0]] <= c_desc.line[0];
      wr_bg_q[c_wctx[WrIdxW-1:0]]   <= c_bg;
      wr_host_q[c_wctx[WrIdxW-1:0]] <= c_host[0];
    end
  end

  // Compare each record with the contexts that still hold its line
  logic rd_conflict;
  logic wr_conflict;
  always_comb begin
    rd_conflict = 1'b0;
    wr_conflict = 1'b0;
    for (int unsigned ctx = 0; ctx < WrCtx; ctx++) begin
      if (wr_state_q[ctx] == CtxMatching && wr_line_q[ctx] == c_desc.line[0]) begin
        rd_conflict = 1'b1;
        wr_conflict = 1'b1;
      end
    end
    for (int unsigned ctx = 0; ctx < RdCtx; ctx++) begin
      if (rd_state_q[ctx] == CtxMatching && rd_line_q[ctx] == c_desc.line[0]) begin
        wr_conflict = 1'b1;
        if (rd_lock_q[ctx] || c_rmw) rd_conflict = 1'b1;
      end
    end
  end

  // Check order and context use
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (rec_rd) begin
        a_read_order : assert (!rd_conflict);
        a_read_ctx_idle :
        assert (c_rctx < HF_RCTX_W'(RdCtx) && rd_state_q[c_rctx[RdIdxW-1:0]] == CtxIdle);
      end
      if (rec_wr) begin
        a_write_order : assert (!wr_conflict);
        a_write_ctx_idle :
        assert (c_wctx < HF_WCTX_W'(WrCtx) && wr_state_q[c_wctx[WrIdxW-1:0]] == CtxIdle);
      end
      a_line_known : assert (!c_valid || c_desc.line[HF_SUB_LINE_W-1:1] == '0);
    end
  end

  // Show that the checked cases are reached
  logic rd_after_write;
  logic wr_after_read;
  always_comb begin
    rd_after_write = 1'b0;
    wr_after_read  = 1'b0;
    for (int unsigned ctx = 0; ctx < WrCtx; ctx++) begin
      if (wr_state_q[ctx] == CtxUnmatched && wr_line_q[ctx] == c_desc.line[0] && c_read) begin
        rd_after_write = 1'b1;
      end
    end
    for (int unsigned ctx = 0; ctx < RdCtx; ctx++) begin
      if (rd_state_q[ctx] == CtxUnmatched && rd_line_q[ctx] == c_desc.line[0] && c_write) begin
        wr_after_read = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_parked_both : cover (parked == 2'b11);
      c_rmw_record : cover (c_rmw && !c_bg);
      c_bg_record : cover (c_bg);
      c_bg_dropped : cover (bg_drop);
      c_read_after_write : cover (rd_after_write);
      c_write_after_read : cover (wr_after_read);
      c_cpl_sent : cover (cpl_sent_valid);
    end
  end

endmodule
