// Scheduler context tables

module hf_sched_ctx
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the context caps are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input hf_rt_cfg_t rt_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Hosts open to the response switch, registered here
    input logic [Cfg.NumHosts-1:0] host_open_i,

    // Allocation by the check stage
    input  logic                    alloc_rd_i,
    input  logic                    alloc_wr_i,
    input  logic                    alloc_bg_i,
    input  logic [   HF_HOST_W-1:0] alloc_host_i,
    output logic [   HF_RCTX_W-1:0] rd_free_idx_o,
    output logic [   HF_WCTX_W-1:0] wr_free_idx_o,
    output logic [Cfg.NumHosts-1:0] rd_ok_o,
    output logic [Cfg.NumHosts-1:0] wr_ok_o,
    output logic [Cfg.NumHosts-1:0] rd_cap_ok_o,
    output logic [Cfg.NumHosts-1:0] wr_cap_ok_o,
    output logic                    bg_ok_o,

    // Context records one cycle after allocation
    input logic                           rec_rd_i,
    input logic                           rec_rd_lock_i,
    input logic                           rec_wr_i,
    input logic                           rec_bg_i,
    input logic       [    HF_RCTX_W-1:0] rec_rctx_i,
    input logic       [    HF_WCTX_W-1:0] rec_wctx_i,
    input logic       [HF_SUB_LINE_W-1:0] rec_line_i,
    input hf_layout_t                     rec_layout_i,
    input logic       [    HF_HOST_W-1:0] rec_host_i,

    // Retirement
    input logic                 rctx_unmatch_valid_i,
    input logic [HF_RCTX_W-1:0] rctx_unmatch_id_i,
    input logic                 rctx_free_valid_i,
    input logic [HF_RCTX_W-1:0] rctx_free_id_i,
    input logic                 wctx_unmatch_valid_i,
    input logic [HF_WCTX_W-1:0] wctx_unmatch_id_i,
    input logic                 wctx_bg_unmatch_valid_i,
    input logic [HF_WCTX_W-1:0] wctx_bg_unmatch_id_i,
    input logic                 wctx_held_valid_i,
    input logic [HF_WCTX_W-1:0] wctx_held_id_i,
    input logic                 wctx_free_valid_i,
    input logic [HF_WCTX_W-1:0] wctx_free_id_i,

    // Write completions that left for their hosts
    input logic                 cpl_sent_valid_i,
    input logic [HF_HOST_W-1:0] cpl_sent_host_i,

    // Line tables for the check stage
    output logic [Cfg.RdCtx-1:0][HF_SUB_LINE_W-1:0] rd_line_o,
    output logic [Cfg.RdCtx-1:0]                    rd_match_o,
    output logic [Cfg.RdCtx-1:0]                    rd_lock_o,
    output logic [Cfg.WrCtx-1:0][HF_SUB_LINE_W-1:0] wr_line_o,
    output logic [Cfg.WrCtx-1:0]                    wr_match_o,
    output logic [Cfg.WrCtx-1:0]                    wr_held_o,

    // Write-back lookup
    input  logic       [    HF_WCTX_W-1:0] wbk_wctx_i,
    output logic       [HF_SUB_LINE_W-1:0] wbk_line_o,
    output hf_layout_t                     wbk_layout_o
);

  localparam int unsigned HostIdxW = (Cfg.NumHosts > 1) ? $clog2(Cfg.NumHosts) : 1;
  localparam int unsigned RdCntW = $clog2(Cfg.RdCtx + 1);
  localparam int unsigned WrCntW = $clog2(Cfg.WrCtx + 1);
  localparam int unsigned RdRsv = Cfg.RdCtxRsv;
  localparam int unsigned WrRsv = Cfg.WrCtxRsv;
  localparam int unsigned RdHostCtx = Cfg.RdCtx - RdRsv;
  localparam int unsigned WrHostCtx = Cfg.WrCtx - WrRsv;
  localparam int unsigned RdHostFfsW = (RdHostCtx > 1) ? $clog2(RdHostCtx) : 1;
  localparam int unsigned WrHostFfsW = (WrHostCtx > 1) ? $clog2(WrHostCtx) : 1;
  localparam int unsigned RdBgFfsW = (RdRsv > 1) ? $clog2(RdRsv) : 1;
  localparam int unsigned WrBgFfsW = (WrRsv > 1) ? $clog2(WrRsv) : 1;
  localparam logic [RdCntW-1:0] RdLimit = RdCntW'(Cfg.RdCtx - Cfg.RdCtxRsv);
  localparam logic [WrCntW-1:0] WrLimit = WrCntW'(Cfg.WrCtx - Cfg.WrCtxRsv);
  localparam int unsigned RdKeep = hf_rd_ctx_host_keep(Cfg);
  localparam int unsigned WrKeep = hf_wr_ctx_host_keep(Cfg);
  // Most read contexts one host holds and most write completions it is owed,
  // which the return buffer's per-host queues are sized to
  localparam int unsigned RdHostMax = hf_rd_ctx_host_max(Cfg);
  localparam int unsigned WrHostMax = hf_wr_ctx_host_max(Cfg);
  // Share sums add the pool count, the kept counts of the other hosts and 1, which takes
  // two bits more than a count
  localparam int unsigned RdSumW = RdCntW + 2;
  localparam int unsigned WrSumW = WrCntW + 2;
  // Compare caps in the wider of the cap field and the count, because a table of fewer
  // than 64 read or 32 write contexts has a count narrower than its cap field
  localparam int unsigned RdCapW = (RdCntW > HF_RCTX_W) ? RdCntW + 1 : HF_RCTX_W + 1;
  localparam int unsigned WrCapW = (WrCntW > HF_WCTX_W) ? WrCntW + 1 : HF_WCTX_W + 1;
  localparam int unsigned BgRdCntW = $clog2(Cfg.RdCtxRsv + 1);
  localparam int unsigned BgWrCntW = $clog2(Cfg.WrCtxRsv + 1);

  // Flags and records
  logic [Cfg.RdCtx-1:0] rd_busy_d;
  logic [Cfg.RdCtx-1:0] rd_busy_q;
  logic [Cfg.RdCtx-1:0] rd_match_d;
  logic [Cfg.RdCtx-1:0] rd_match_q;
  logic [Cfg.RdCtx-1:0] rd_lock_q;
  logic [Cfg.RdCtx-1:0][HF_SUB_LINE_W-1:0] rd_line_q;
  logic [Cfg.RdCtx-1:0][HF_HOST_W-1:0] rd_host_q;
  logic [Cfg.RdCtx-1:0] rd_bg_q;

  logic [Cfg.WrCtx-1:0] wr_busy_d;
  logic [Cfg.WrCtx-1:0] wr_busy_q;
  logic [Cfg.WrCtx-1:0] wr_match_d;
  logic [Cfg.WrCtx-1:0] wr_match_q;
  logic [Cfg.WrCtx-1:0] wr_held_d;
  logic [Cfg.WrCtx-1:0] wr_held_q;
  logic [Cfg.WrCtx-1:0][HF_SUB_LINE_W-1:0] wr_line_q;
  hf_layout_t [Cfg.WrCtx-1:0] wr_layout_q;
  logic [Cfg.WrCtx-1:0][HF_HOST_W-1:0] wr_host_q;
  logic [Cfg.WrCtx-1:0] wr_bg_q;

  // Frees are applied one cycle late, so the host lookup of a freed context starts at a
  // flop ahead of the cap and share sums
  logic rd_free_q;
  logic [HF_RCTX_W-1:0] rd_free_id_q;
  logic wr_free_q;
  logic [HF_WCTX_W-1:0] wr_free_id_q;
  logic [HF_HOST_W-1:0] rd_free_host;
  logic [HF_HOST_W-1:0] wr_free_host;
  logic rd_free_bg;
  logic wr_free_bg;
  logic rd_free_host_q;
  logic wr_free_host_q;
  logic alloc_host_rd;
  logic alloc_host_wr;

  // Write completions sent, applied one cycle late like the frees. A host
  // write is owed to its host from its allocation until its completion has
  // left, which outlasts its context, freed at B.
  logic cpl_sent_q;
  logic [HF_HOST_W-1:0] cpl_sent_host_q;
  logic [Cfg.NumHosts-1:0][WrCntW-1:0] wr_owed_d;
  logic [Cfg.NumHosts-1:0][WrCntW-1:0] wr_owed_q;
  logic [Cfg.NumHosts-1:0][WrCntW:0] wr_owed_stay;

  // Background sequences, counted apart from the hosts and held to the reserve
  logic [BgRdCntW-1:0] bg_rd_count_d;
  logic [BgRdCntW-1:0] bg_rd_count_q;
  logic [BgWrCntW-1:0] bg_wr_count_d;
  logic [BgWrCntW-1:0] bg_wr_count_q;
  logic bg_ok_q;

  logic [Cfg.NumHosts-1:0][RdCntW-1:0] rd_count_d;
  logic [Cfg.NumHosts-1:0][RdCntW-1:0] rd_count_q;
  logic [Cfg.NumHosts-1:0][WrCntW-1:0] wr_count_d;
  logic [Cfg.NumHosts-1:0][WrCntW-1:0] wr_count_q;
  logic [RdCntW-1:0] rd_total_d;
  logic [RdCntW-1:0] rd_total_q;
  logic [WrCntW-1:0] wr_total_d;
  logic [WrCntW-1:0] wr_total_q;

  logic rd_free_valid;
  logic wr_free_valid;
  logic [Cfg.NumHosts-1:0] rd_cap_ok_d;
  logic [Cfg.NumHosts-1:0] rd_cap_ok_q;
  logic [Cfg.NumHosts-1:0] wr_cap_ok_d;
  logic [Cfg.NumHosts-1:0] wr_cap_ok_q;
  logic [RdCntW:0] rd_total_stay;
  logic [WrCntW:0] wr_total_stay;
  logic [Cfg.NumHosts-1:0][RdCntW:0] rd_stay;
  logic [Cfg.NumHosts-1:0][WrCntW:0] wr_stay;
  logic [Cfg.NumHosts-1:0] rd_low;
  logic [Cfg.NumHosts-1:0] wr_low;
  logic [Cfg.NumHosts-1:0] rd_below_max;
  logic [Cfg.NumHosts-1:0][RdCntW:0] rd_kept;
  logic [Cfg.NumHosts-1:0][WrCntW:0] wr_kept;
  logic [RdSumW-1:0] rd_kept_sum;
  logic [WrSumW-1:0] wr_kept_sum;
  logic rd_alloc_low;
  logic wr_alloc_low;
  logic [Cfg.NumHosts-1:0] host_open_q;
  logic [Cfg.NumHosts-1:0] rd_share_ok_d;
  logic [Cfg.NumHosts-1:0] rd_share_ok_q;
  logic [Cfg.NumHosts-1:0] wr_share_ok_d;
  logic [Cfg.NumHosts-1:0] wr_share_ok_q;
  logic rd_pool_ok_d;
  logic rd_pool_ok_q;
  logic wr_pool_ok_d;
  logic wr_pool_ok_q;
  logic [Cfg.RdCtx-1:0] rd_alloc_onehot;
  logic [Cfg.WrCtx-1:0] wr_alloc_onehot;
  logic rd_host_free_valid;
  logic wr_host_free_valid;
  logic rd_bg_free_valid;
  logic wr_bg_free_valid;
  logic [RdHostFfsW-1:0] rd_host_idx;
  logic [WrHostFfsW-1:0] wr_host_idx;
  logic [RdBgFfsW-1:0] rd_bg_idx;
  logic [WrBgFfsW-1:0] wr_bg_idx;
  logic [RdHostCtx-1:0] rd_host_onehot;
  logic [WrHostCtx-1:0] wr_host_onehot;
  logic [RdRsv-1:0] rd_bg_onehot;
  logic [WrRsv-1:0] wr_bg_onehot;

  // Find free contexts, host ones below the reserve and background ones in it
  // The reserve is kept at the top of each table, so ARID and AWID tell a
  // background sequence from host traffic at the port.
  hf_ffs #(
      .W(RdHostCtx)
  ) u_rd_ffs (
      .in_i    (~rd_busy_q[RdHostCtx-1:0]),
      .valid_o (rd_host_free_valid),
      .idx_o   (rd_host_idx),
      .onehot_o(rd_host_onehot)
  );

  hf_ffs #(
      .W(RdRsv)
  ) u_rd_bg_ffs (
      .in_i    (~rd_busy_q[Cfg.RdCtx-1:RdHostCtx]),
      .valid_o (rd_bg_free_valid),
      .idx_o   (rd_bg_idx),
      .onehot_o(rd_bg_onehot)
  );

  hf_ffs #(
      .W(WrHostCtx)
  ) u_wr_ffs (
      .in_i    (~wr_busy_q[WrHostCtx-1:0]),
      .valid_o (wr_host_free_valid),
      .idx_o   (wr_host_idx),
      .onehot_o(wr_host_onehot)
  );

  hf_ffs #(
      .W(WrRsv)
  ) u_wr_bg_ffs (
      .in_i    (~wr_busy_q[Cfg.WrCtx-1:WrHostCtx]),
      .valid_o (wr_bg_free_valid),
      .idx_o   (wr_bg_idx),
      .onehot_o(wr_bg_onehot)
  );

  // Select the range of this cycle's allocation
  assign rd_free_valid = alloc_bg_i ? rd_bg_free_valid : rd_host_free_valid;
  assign wr_free_valid = alloc_bg_i ? wr_bg_free_valid : wr_host_free_valid;
  assign rd_alloc_onehot = alloc_bg_i ? {rd_bg_onehot, RdHostCtx'(0)} : {RdRsv'(0), rd_host_onehot};
  assign wr_alloc_onehot = alloc_bg_i ? {wr_bg_onehot, WrHostCtx'(0)} : {WrRsv'(0), wr_host_onehot};
  assign rd_free_idx_o = alloc_bg_i ? HF_RCTX_W'(RdHostCtx) + HF_RCTX_W'(rd_bg_idx) :
                                      HF_RCTX_W'(rd_host_idx);
  assign wr_free_idx_o = alloc_bg_i ? HF_WCTX_W'(WrHostCtx) + HF_WCTX_W'(wr_bg_idx) :
                                      HF_WCTX_W'(wr_host_idx);

  // Split allocations and frees between hosts and background sequences
  assign alloc_host_rd = alloc_rd_i && !alloc_bg_i;
  assign alloc_host_wr = alloc_wr_i && !alloc_bg_i;
  assign rd_free_bg = rd_bg_q[rd_free_id_q];
  assign wr_free_bg = wr_bg_q[wr_free_id_q];
  assign rd_free_host_q = rd_free_q && !rd_free_bg;
  assign wr_free_host_q = wr_free_q && !wr_free_bg;

  // Check caps, shares and the pool for the next cycle
  // Every outcome of this cycle's allocation is compared ahead of it, so the
  // late decision only selects one. The pool count equals the busy count, so a
  // pool below its limit always has a free context. The write cap flag also
  // needs the host to be owed fewer writes than its completion queue holds, so
  // a host whose completions wait stops only itself.
  always_comb begin
    rd_total_stay = {1'b0, rd_total_q} - (RdCntW + 1)'(rd_free_host_q);
    wr_total_stay = {1'b0, wr_total_q} - (WrCntW + 1)'(wr_free_host_q);
    rd_pool_ok_d = alloc_host_rd ? (rd_total_stay + (RdCntW + 1)'(1) < {1'b0, RdLimit}) :
                                   (rd_total_stay < {1'b0, RdLimit});
    wr_pool_ok_d = alloc_host_wr ? (wr_total_stay + (WrCntW + 1)'(1) < {1'b0, WrLimit}) :
                                   (wr_total_stay < {1'b0, WrLimit});

    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      logic [RdCapW-1:0] rd_cap;
      logic [WrCapW-1:0] wr_cap;
      logic own;
      own = alloc_host_i == HF_HOST_W'(host);
      rd_cap = RdCapW'(rt_cfg_i.rd_ctx_cap);
      wr_cap = WrCapW'(rt_cfg_i.wr_ctx_cap);
      rd_stay[host] = {1'b0, rd_count_q[host]} -
                      (RdCntW + 1)'(rd_free_host_q && (rd_free_host == HF_HOST_W'(host)));
      wr_stay[host] = {1'b0, wr_count_q[host]} -
                      (WrCntW + 1)'(wr_free_host_q && (wr_free_host == HF_HOST_W'(host)));
      wr_owed_stay[host] = {1'b0, wr_owed_q[host]} -
                           (WrCntW + 1)'(cpl_sent_q && (cpl_sent_host_q == HF_HOST_W'(host)));
      rd_cap_ok_d[host] = (alloc_host_rd && own) ?
          (RdCapW'(rd_stay[host]) + RdCapW'(1) < rd_cap) : (RdCapW'(rd_stay[host]) < rd_cap);
      wr_cap_ok_d[host] = (alloc_host_wr && own) ?
          (WrCapW'(wr_stay[host]) + WrCapW'(1) < wr_cap &&
           wr_owed_stay[host] + (WrCntW + 1)'(1) < (WrCntW + 1)'(WrHostMax)) :
          (WrCapW'(wr_stay[host]) < wr_cap && wr_owed_stay[host] < (WrCntW + 1)'(WrHostMax));
    end
  end

  // Share the host part of each table
  // Every host can always take its kept contexts. Beyond them it takes one
  // only while it is open to the response switch and a context is free
  // besides those that the other hosts can still claim as kept. A read also
  // needs its host to hold fewer than half of the host part. A host that gives
  // no response credits is closed, so the finished reads that wait for its
  // credits hold no more than its kept read contexts, and however many such
  // hosts there are, the others find their kept contexts and the rest of the
  // host part. Finished writes hold no context, and the completions owed to a
  // host take the place of the half in the write cap flag.
  always_comb begin
    rd_kept_sum = '0;
    wr_kept_sum = '0;
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      rd_low[host] = rd_stay[host] < (RdCntW + 1)'(RdKeep);
      wr_low[host] = wr_stay[host] < (WrCntW + 1)'(WrKeep);
      rd_below_max[host] = rd_stay[host] < (RdCntW + 1)'(RdHostMax);
      rd_kept[host] = rd_low[host] ? (RdCntW + 1)'(RdKeep) - rd_stay[host] : '0;
      wr_kept[host] = wr_low[host] ? (WrCntW + 1)'(WrKeep) - wr_stay[host] : '0;
      rd_kept_sum = rd_kept_sum + RdSumW'(rd_kept[host]);
      wr_kept_sum = wr_kept_sum + WrSumW'(wr_kept[host]);
    end
    rd_alloc_low = alloc_host_rd && rd_low[HostIdxW'(alloc_host_i)];
    wr_alloc_low = alloc_host_wr && wr_low[HostIdxW'(alloc_host_i)];

    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      logic own;
      logic [RdSumW-1:0] rd_room;
      logic [WrSumW-1:0] wr_room;
      own = alloc_host_i == HF_HOST_W'(host);

      // Read share: the open flag, the own count, and the pool with the others' kept contexts
      rd_room = RdSumW'(rd_total_stay) + rd_kept_sum - RdSumW'(rd_kept[host]);
      if (alloc_host_rd && own) begin
        rd_share_ok_d[host] = rd_stay[host] + (RdCntW + 1)'(1) < (RdCntW + 1)'(RdKeep) ||
                              (host_open_q[host] &&
                               rd_stay[host] + (RdCntW + 1)'(1) < (RdCntW + 1)'(RdHostMax) &&
                               rd_room + RdSumW'(1) < RdSumW'(RdLimit));
      end else if (alloc_host_rd) begin
        rd_share_ok_d[host] = rd_low[host] ||
                              (host_open_q[host] && rd_below_max[host] &&
                               rd_room + RdSumW'(!rd_alloc_low) < RdSumW'(RdLimit));
      end else begin
        rd_share_ok_d[host] = rd_low[host] ||
                              (host_open_q[host] && rd_below_max[host] &&
                               rd_room < RdSumW'(RdLimit));
      end

      // Write share, the same rule
      wr_room = WrSumW'(wr_total_stay) + wr_kept_sum - WrSumW'(wr_kept[host]);
      if (alloc_host_wr && own) begin
        wr_share_ok_d[host] = wr_stay[host] + (WrCntW + 1)'(1) < (WrCntW + 1)'(WrKeep) ||
                              (host_open_q[host] && wr_room + WrSumW'(1) < WrSumW'(WrLimit));
      end else if (alloc_host_wr) begin
        wr_share_ok_d[host] = wr_low[host] ||
                              (host_open_q[host] &&
                               wr_room + WrSumW'(!wr_alloc_low) < WrSumW'(WrLimit));
      end else begin
        wr_share_ok_d[host] = wr_low[host] || (host_open_q[host] && wr_room < WrSumW'(WrLimit));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cap_ok_q   <= '0;
      wr_cap_ok_q   <= '0;
      host_open_q   <= '0;
      rd_share_ok_q <= '0;
      wr_share_ok_q <= '0;
      rd_pool_ok_q  <= 1'b0;
      wr_pool_ok_q  <= 1'b0;
    end else begin
      rd_cap_ok_q   <= rd_cap_ok_d;
      wr_cap_ok_q   <= wr_cap_ok_d;
      host_open_q   <= host_open_i;
      rd_share_ok_q <= rd_share_ok_d;
      wr_share_ok_q <= wr_share_ok_d;
      rd_pool_ok_q  <= rd_pool_ok_d;
      wr_pool_ok_q  <= wr_pool_ok_d;
    end
  end

  // Take a background sequence only while both reserves have room
  always_comb begin
    bg_rd_count_d = bg_rd_count_q;
    bg_wr_count_d = bg_wr_count_q;
    if (alloc_bg_i && !(rd_free_q && rd_free_bg)) bg_rd_count_d = bg_rd_count_q + BgRdCntW'(1);
    else if (!alloc_bg_i && rd_free_q && rd_free_bg) bg_rd_count_d = bg_rd_count_q - BgRdCntW'(1);
    if (alloc_bg_i && !(wr_free_q && wr_free_bg)) bg_wr_count_d = bg_wr_count_q + BgWrCntW'(1);
    else if (!alloc_bg_i && wr_free_q && wr_free_bg) bg_wr_count_d = bg_wr_count_q - BgWrCntW'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_rd_count_q <= '0;
      bg_wr_count_q <= '0;
      bg_ok_q       <= 1'b0;
    end else begin
      bg_rd_count_q <= bg_rd_count_d;
      bg_wr_count_q <= bg_wr_count_d;
      bg_ok_q       <= (bg_rd_count_d < BgRdCntW'(Cfg.RdCtxRsv)) &&
                       (bg_wr_count_d < BgWrCntW'(Cfg.WrCtxRsv));
    end
  end

  assign bg_ok_o     = bg_ok_q;

  // A host's own limits, which also keep it out of the pending list
  assign rd_cap_ok_o = rd_cap_ok_q & rd_share_ok_q;
  assign wr_cap_ok_o = wr_cap_ok_q & wr_share_ok_q;
  assign rd_ok_o     = rd_cap_ok_o & {Cfg.NumHosts{rd_pool_ok_q}};
  assign wr_ok_o     = wr_cap_ok_o & {Cfg.NumHosts{wr_pool_ok_q}};

  // Update busy flags
  always_comb begin
    rd_busy_d = rd_busy_q;
    wr_busy_d = wr_busy_q;
    if (rd_free_q) rd_busy_d[rd_free_id_q] = 1'b0;
    if (wr_free_q) wr_busy_d[wr_free_id_q] = 1'b0;
    if (alloc_rd_i) rd_busy_d = rd_busy_d | rd_alloc_onehot;
    if (alloc_wr_i) wr_busy_d = wr_busy_d | wr_alloc_onehot;
  end

  // Update match flags
  always_comb begin
    rd_match_d = rd_match_q;
    wr_match_d = wr_match_q;
    if (rctx_unmatch_valid_i) rd_match_d[rctx_unmatch_id_i] = 1'b0;
    if (wctx_unmatch_valid_i) wr_match_d[wctx_unmatch_id_i] = 1'b0;
    if (wctx_bg_unmatch_valid_i) wr_match_d[wctx_bg_unmatch_id_i] = 1'b0;
    if (rec_rd_i) rd_match_d[rec_rctx_i] = 1'b1;
    if (rec_wr_i) wr_match_d[rec_wctx_i] = 1'b1;
  end

  // Mark sparing lines whose lock outlives their B
  always_comb begin
    wr_held_d = wr_held_q;
    if (wctx_bg_unmatch_valid_i) wr_held_d[wctx_bg_unmatch_id_i] = 1'b0;
    if (wctx_held_valid_i) wr_held_d[wctx_held_id_i] = 1'b1;
  end

  // Update per-host and pool counts
  assign rd_free_host = rd_host_q[rd_free_id_q];
  assign wr_free_host = wr_host_q[wr_free_id_q];

  always_comb begin
    rd_total_d = rd_total_q;
    wr_total_d = wr_total_q;
    if (alloc_host_rd && !rd_free_host_q) rd_total_d = rd_total_q + RdCntW'(1);
    else if (!alloc_host_rd && rd_free_host_q) rd_total_d = rd_total_q - RdCntW'(1);
    if (alloc_host_wr && !wr_free_host_q) wr_total_d = wr_total_q + WrCntW'(1);
    else if (!alloc_host_wr && wr_free_host_q) wr_total_d = wr_total_q - WrCntW'(1);

    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      logic rd_inc;
      logic rd_dec;
      logic wr_inc;
      logic wr_dec;
      logic owed_dec;
      rd_inc = alloc_host_rd && (alloc_host_i == HF_HOST_W'(host));
      rd_dec = rd_free_host_q && (rd_free_host == HF_HOST_W'(host));
      wr_inc = alloc_host_wr && (alloc_host_i == HF_HOST_W'(host));
      wr_dec = wr_free_host_q && (wr_free_host == HF_HOST_W'(host));
      owed_dec = cpl_sent_q && (cpl_sent_host_q == HF_HOST_W'(host));
      rd_count_d[host] = rd_count_q[host];
      wr_count_d[host] = wr_count_q[host];
      wr_owed_d[host] = wr_owed_q[host];
      if (rd_inc && !rd_dec) rd_count_d[host] = rd_count_q[host] + RdCntW'(1);
      else if (!rd_inc && rd_dec) rd_count_d[host] = rd_count_q[host] - RdCntW'(1);
      if (wr_inc && !wr_dec) wr_count_d[host] = wr_count_q[host] + WrCntW'(1);
      else if (!wr_inc && wr_dec) wr_count_d[host] = wr_count_q[host] - WrCntW'(1);
      if (wr_inc && !owed_dec) wr_owed_d[host] = wr_owed_q[host] + WrCntW'(1);
      else if (!wr_inc && owed_dec) wr_owed_d[host] = wr_owed_q[host] - WrCntW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q    <= '0;
      wr_busy_q    <= '0;
      rd_match_q   <= '0;
      wr_match_q   <= '0;
      wr_held_q    <= '0;
      rd_free_q    <= 1'b0;
      rd_free_id_q <= '0;
      wr_free_q    <= 1'b0;
      wr_free_id_q <= '0;
      rd_count_q   <= '0;
      wr_count_q   <= '0;
      rd_total_q   <= '0;
      wr_total_q   <= '0;
    end else begin
      rd_busy_q    <= rd_busy_d;
      wr_busy_q    <= wr_busy_d;
      rd_match_q   <= rd_match_d;
      wr_match_q   <= wr_match_d;
      wr_held_q    <= wr_held_d;
      rd_free_q    <= rctx_free_valid_i;
      rd_free_id_q <= rctx_free_id_i;
      wr_free_q    <= wctx_free_valid_i;
      wr_free_id_q <= wctx_free_id_i;
      rd_count_q   <= rd_count_d;
      wr_count_q   <= wr_count_d;
      rd_total_q   <= rd_total_d;
      wr_total_q   <= wr_total_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_sent_q      <= 1'b0;
      cpl_sent_host_q <= '0;
      wr_owed_q       <= '0;
    end else begin
      cpl_sent_q      <= cpl_sent_valid_i;
      cpl_sent_host_q <= cpl_sent_host_i;
      wr_owed_q       <= wr_owed_d;
    end
  end

  // Write context records
  always_ff @(posedge clk_i) begin
    if (rec_rd_i) begin
      rd_line_q[rec_rctx_i] <= rec_line_i;
      rd_lock_q[rec_rctx_i] <= rec_rd_lock_i;
      rd_host_q[rec_rctx_i] <= rec_host_i;
      rd_bg_q[rec_rctx_i]   <= rec_bg_i;
    end
    if (rec_wr_i) begin
      wr_line_q[rec_wctx_i]   <= rec_line_i;
      wr_layout_q[rec_wctx_i] <= rec_layout_i;
      wr_host_q[rec_wctx_i]   <= rec_host_i;
      wr_bg_q[rec_wctx_i]     <= rec_bg_i;
    end
  end

  assign rd_line_o    = rd_line_q;
  assign rd_match_o   = rd_match_q;
  assign rd_lock_o    = rd_match_q & rd_lock_q;
  assign wr_line_o    = wr_line_q;
  assign wr_match_o   = wr_match_q;
  assign wr_held_o    = wr_held_q & wr_match_q;
  assign wbk_line_o   = wr_line_q[wbk_wctx_i];
  assign wbk_layout_o = wr_layout_q[wbk_wctx_i];

`ifndef SYNTHESIS
  // Same-line conflict of a new record with any context still matching
  logic order_violation;
  always_comb begin
    order_violation = 1'b0;
    for (int unsigned ctx = 0; ctx < Cfg.RdCtx; ctx++) begin
      if (rd_match_q[ctx] && rd_line_q[ctx] == rec_line_i) begin
        if (rec_wr_i || (rec_rd_i && (rec_rd_lock_i || rd_lock_q[ctx]))) order_violation = 1'b1;
      end
    end
    for (int unsigned ctx = 0; ctx < Cfg.WrCtx; ctx++) begin
      if (wr_match_q[ctx] && wr_line_q[ctx] == rec_line_i && (rec_rd_i || rec_wr_i)) begin
        order_violation = 1'b1;
      end
    end
  end

  a_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_violation);
  a_rd_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_rd_i |-> rd_free_valid);
  a_wr_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_wr_i |-> wr_free_valid);
  a_rd_record_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_rd_i |-> rec_bg_i == (32'(rec_rctx_i) >= RdHostCtx));
  a_wr_record_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_wr_i |-> rec_bg_i == (32'(rec_wctx_i) >= WrHostCtx));
  a_rd_alloc_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_host_rd |-> rd_ok_o[HostIdxW'(alloc_host_i)]);
  a_wr_alloc_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_host_wr |-> wr_ok_o[HostIdxW'(alloc_host_i)]);
  a_bg_alloc_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_bg_i |-> bg_ok_o && alloc_rd_i && alloc_wr_i);
  a_bg_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bg_rd_count_q) <= Cfg.RdCtxRsv && 32'(bg_wr_count_q) <= Cfg.WrCtxRsv);
  a_wr_unmatch_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wctx_unmatch_valid_i && wctx_bg_unmatch_valid_i
      |-> wctx_unmatch_id_i != wctx_bg_unmatch_id_i);
  a_wr_held_matching :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wctx_held_valid_i |-> wr_match_q[wctx_held_id_i] && wr_bg_q[wctx_held_id_i]);
  a_wr_bg_unmatch_matching :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wctx_bg_unmatch_valid_i
      |-> wr_match_q[wctx_bg_unmatch_id_i] && wr_bg_q[wctx_bg_unmatch_id_i]);
  a_rd_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rctx_free_valid_i
      |-> rd_busy_q[rctx_free_id_i] && !(rd_free_q && rd_free_id_q == rctx_free_id_i));
  a_wr_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wctx_free_valid_i
      |-> wr_busy_q[wctx_free_id_i] && !(wr_free_q && wr_free_id_q == wctx_free_id_i));
  a_rd_free_unmatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rctx_free_valid_i |-> !rd_match_q[rctx_free_id_i] ||
                            (rctx_unmatch_valid_i && rctx_unmatch_id_i == rctx_free_id_i));
  a_wr_free_unmatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wctx_free_valid_i |-> !wr_match_q[wctx_free_id_i] ||
                            (wctx_unmatch_valid_i && wctx_unmatch_id_i == wctx_free_id_i) ||
                            (wctx_bg_unmatch_valid_i && wctx_bg_unmatch_id_i == wctx_free_id_i));
  a_rd_unmatch_matching :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rctx_unmatch_valid_i |-> rd_match_q[rctx_unmatch_id_i]);
  a_wr_unmatch_matching :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wctx_unmatch_valid_i |-> wr_match_q[wctx_unmatch_id_i]);
  a_rd_record_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_rd_i |-> rd_busy_q[rec_rctx_i] && !rd_match_q[rec_rctx_i]);
  a_wr_record_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_wr_i |-> wr_busy_q[rec_wctx_i] && !wr_match_q[rec_wctx_i]);
  a_rd_match_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_match_q & ~rd_busy_q) == '0);
  a_wr_match_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_match_q & ~wr_busy_q) == '0);
  // The free host contexts cover what every host can still claim as kept
  logic [RdSumW-1:0] rd_kept_due;
  logic [WrSumW-1:0] wr_kept_due;
  always_comb begin
    rd_kept_due = '0;
    wr_kept_due = '0;
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (32'(rd_count_q[host]) < RdKeep) rd_kept_due += RdSumW'(RdKeep - 32'(rd_count_q[host]));
      if (32'(wr_count_q[host]) < WrKeep) wr_kept_due += WrSumW'(WrKeep - 32'(wr_count_q[host]));
    end
  end

  a_rd_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      RdSumW'(rd_total_q) + rd_kept_due <= RdSumW'(RdLimit));
  a_wr_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      WrSumW'(wr_total_q) + wr_kept_due <= WrSumW'(WrLimit));

  // No host holds more than its share, and its busy write contexts are owed
  for (genvar host = 0; host < Cfg.NumHosts; host++) begin : gen_share_check
    a_rd_share :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_count_q[host]) <= RdHostMax);
    a_wr_share :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_owed_q[host]) <= WrHostMax);
    a_wr_owed_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_count_q[host] <= wr_owed_q[host]);
  end

  // A completion waits only for a write whose context is freed, so one leaves
  // only for a host that is owed more writes than it has busy
  a_cpl_sent_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_sent_q |-> 32'(cpl_sent_host_q) < Cfg.NumHosts &&
                     wr_owed_q[HostIdxW'(cpl_sent_host_q)] > wr_count_q[HostIdxW'(cpl_sent_host_q)]);

  a_rd_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_total_q <= RdLimit);
  a_wr_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_total_q <= WrLimit);

  // Pool and reserve counts match the busy flags of their part
  int unsigned rd_host_busy;
  int unsigned wr_host_busy;
  int unsigned rd_bg_busy;
  int unsigned wr_bg_busy;
  assign rd_host_busy = $countones(rd_busy_q[RdHostCtx-1:0]);
  assign wr_host_busy = $countones(wr_busy_q[WrHostCtx-1:0]);
  assign rd_bg_busy   = $countones(rd_busy_q[Cfg.RdCtx-1:RdHostCtx]);
  assign wr_bg_busy   = $countones(wr_busy_q[Cfg.WrCtx-1:WrHostCtx]);

  a_rd_total_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_total_q) == rd_host_busy);
  a_wr_total_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_total_q) == wr_host_busy);
  a_bg_rd_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bg_rd_count_q) == rd_bg_busy);
  a_bg_wr_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bg_wr_count_q) == wr_bg_busy);

  // A host whose next count is below its kept count and its cap, and which is
  // owed fewer than the most writes, may take a context then
  logic [Cfg.NumHosts-1:0] rd_kept_open;
  logic [Cfg.NumHosts-1:0] wr_kept_open;
  always_comb begin
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      rd_kept_open[host] = 32'(rd_count_d[host]) < RdKeep &&
                           32'(rd_count_d[host]) < 32'(rt_cfg_i.rd_ctx_cap);
      wr_kept_open[host] = 32'(wr_count_d[host]) < WrKeep &&
                           32'(wr_count_d[host]) < 32'(rt_cfg_i.wr_ctx_cap) &&
                           32'(wr_owed_d[host]) < WrHostMax;
    end
  end

  for (genvar host = 0; host < Cfg.NumHosts; host++) begin : gen_kept_check
    a_rd_kept_ok :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_kept_open[host] |=> rd_ok_o[host]);
    a_wr_kept_ok :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_kept_open[host] |=> wr_ok_o[host]);
  end

  // A closed host takes no context beyond its kept ones
  for (genvar host = 0; host < Cfg.NumHosts; host++) begin : gen_closed_check
    a_rd_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !host_open_q[host] && 32'(rd_count_d[host]) >= RdKeep |=> !rd_cap_ok_o[host]);
    a_wr_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !host_open_q[host] && 32'(wr_count_d[host]) >= WrKeep |=> !wr_cap_ok_o[host]);
  end

  // A host owed the most writes takes no write context, kept ones included
  for (genvar host = 0; host < Cfg.NumHosts; host++) begin : gen_owed_check
    a_wr_owed_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(wr_owed_d[host]) >= WrHostMax |=> !wr_cap_ok_o[host]);
  end

`endif

endmodule
