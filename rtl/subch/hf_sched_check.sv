// Scheduler line-order check

module hf_sched_check
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input hf_rank_state_t [HF_RANKS-1:0] rank_i,

    // Check stage registers
    input logic                     b_valid_i,
    input logic                     b_wbk_i,
    input logic                     b_bg_i,
    input hf_kind_e                 b_kind_i,
    input logic                     b_demand_i,
    input logic                     b_squash_i,
    input logic     [HF_HOST_W-1:0] b_host_i,
    input hf_desc_t                 b_desc_i,

    // Context tables
    input logic [Cfg.RdCtx-1:0][HF_SUB_LINE_W-1:0] rd_line_i,
    input logic [Cfg.RdCtx-1:0]                    rd_match_i,
    input logic [Cfg.RdCtx-1:0]                    rd_lock_i,
    input logic [Cfg.WrCtx-1:0][HF_SUB_LINE_W-1:0] wr_line_i,
    input logic [Cfg.WrCtx-1:0]                    wr_match_i,
    input logic [Cfg.WrCtx-1:0]                    wr_held_i,

    // Resources
    input logic [   HF_RCTX_W-1:0] rd_free_idx_i,
    input logic [   HF_WCTX_W-1:0] wr_free_idx_i,
    input logic [Cfg.NumHosts-1:0] rd_ok_i,
    input logic [Cfg.NumHosts-1:0] wr_ok_i,
    input logic [Cfg.NumHosts-1:0] rd_cap_ok_i,
    input logic [Cfg.NumHosts-1:0] wr_cap_ok_i,
    input logic                    ar_ok_i,
    input logic                    wq_ok_i,
    input logic                    bg_ok_i,

    // Decision
    output logic                    issue_o,
    output logic                    bg_issue_o,
    output logic                    bg_drop_o,
    input  logic                    bg_drop_room_i,
    output logic                    alloc_bg_o,
    output logic                    bg_parked_o,
    output logic [Cfg.NumHosts-1:0] pop_o,
    output logic                    alloc_rd_o,
    output logic                    alloc_wr_o,
    output logic                    use_ar_o,
    output logic                    use_wq_o,
    output logic [Cfg.NumHosts-1:0] parked_o,

    // Hosts with a command in the check or park stage, and removed heads
    output logic [Cfg.NumHosts-1:0] hold_o,
    input  logic [Cfg.NumHosts-1:0] drop_i,

    // Issue stage registers
    output logic                       c_valid_o,
    output logic                       c_read_o,
    output logic                       c_write_o,
    output logic                       c_rmw_o,
    output logic                       c_bg_o,
    output hf_kind_e                   c_kind_o,
    output logic                       c_demand_o,
    output logic       [HF_HOST_W-1:0] c_host_o,
    output hf_desc_t                   c_desc_o,
    output logic       [HF_RCTX_W-1:0] c_rctx_o,
    output logic       [HF_WCTX_W-1:0] c_wctx_o,
    output hf_layout_t                 c_layout_o,
    output hf_layout_t                 c_wr_layout_o
);

  // The last pending place is kept for the background request
  localparam int unsigned Pending = Cfg.PendingDepth;
  localparam int unsigned PendSlots = Pending + 1;
  localparam int unsigned BgPend = Pending;
  localparam int unsigned PendIdxW = $clog2(PendSlots);
  localparam int unsigned PendFfsW = (Pending > 1) ? $clog2(Pending) : 1;
  localparam int unsigned RdIdxW = (Cfg.RdCtx > 1) ? $clog2(Cfg.RdCtx) : 1;
  localparam int unsigned WrIdxW = (Cfg.WrCtx > 1) ? $clog2(Cfg.WrCtx) : 1;
  localparam int unsigned TargetW = HF_RCTX_W;
  localparam int unsigned HostIdxW = (Cfg.NumHosts > 1) ? $clog2(Cfg.NumHosts) : 1;
  localparam int unsigned WinIdxW = $clog2(HF_SPARE_WINDOW_W);

  // Requesters that can park: the hosts, and the background request last
  localparam int unsigned Reqs = Cfg.NumHosts + 1;
  localparam int unsigned BgReq = Cfg.NumHosts;
  localparam int unsigned ReqIdxW = $clog2(Reqs);

  typedef enum logic [1:0] {
    TargetRead,
    TargetWrite,
    TargetPending
  } target_e;

  // Decision terms
  logic [HostIdxW-1:0] host_idx;
  logic [ReqIdxW-1:0] req_idx;
  logic host_cmd;
  logic bg_cmd;
  logic req_cmd;
  logic write_class;
  logic need_rd;
  logic need_wr;
  logic full_wr;
  logic [Cfg.RdCtx-1:0] rd_hit;
  logic [Cfg.WrCtx-1:0] wr_hit;
  logic prev_hit;
  logic [PendSlots-1:0] pend_hit;
  logic conflict;
  logic hold;
  logic res_ok;
  logic host_issue;
  logic bg_issue;
  logic bg_yield;
  logic bg_drop;
  logic req_issue;
  logic park;
  hf_layout_t layout;
  hf_layout_t wr_layout;
  hf_rank_state_t rank;
  logic [HF_RANK_LINE_W-1:0] rank_line;
  logic [HF_RANK_LINE_W-1:0] mark_offset;
  logic below_mark;
  logic in_window;
  logic published;

  // Issue stage
  logic c_valid_q;
  logic c_read_q;
  logic c_write_q;
  logic c_rmw_q;
  logic c_bg_q;
  hf_kind_e c_kind_q;
  logic c_demand_q;
  logic [HF_HOST_W-1:0] c_host_q;
  hf_desc_t c_desc_q;
  logic [HF_RCTX_W-1:0] c_rctx_q;
  logic [HF_WCTX_W-1:0] c_wctx_q;
  hf_layout_t c_layout_q;
  hf_layout_t c_wr_layout_q;

  // Park stage
  logic park_valid_q;
  logic [ReqIdxW-1:0] park_req_q;
  logic [Cfg.RdCtx-1:0] park_rd_hit_d;
  logic [Cfg.RdCtx-1:0] park_rd_hit_q;
  logic [Cfg.WrCtx-1:0] park_wr_hit_d;
  logic [Cfg.WrCtx-1:0] park_wr_hit_q;
  logic [PendSlots-1:0] park_pend_hit_q;
  logic [Cfg.RdCtx-1:0] rd_live;
  logic [Cfg.WrCtx-1:0] wr_live;
  logic [PendSlots-1:0] pend_live;
  logic rd_live_any;
  logic wr_live_any;
  logic pend_live_any;
  logic [RdIdxW-1:0] rd_live_idx;
  logic [WrIdxW-1:0] wr_live_idx;
  logic [PendIdxW-1:0] pend_live_idx;

  // Parked hosts and background request
  logic [Reqs-1:0] parked_d;
  logic [Reqs-1:0] parked_q;
  logic [Reqs-1:0] armed_d;
  logic [Reqs-1:0] armed_q;
  target_e [Reqs-1:0] target_kind_d;
  target_e [Reqs-1:0] target_kind_q;
  logic [Reqs-1:0][TargetW-1:0] target_idx_d;
  logic [Reqs-1:0][TargetW-1:0] target_idx_q;
  logic [Reqs-1:0] target_active;

  // Pending list of parked write-class heads
  logic [PendSlots-1:0] pend_valid_d;
  logic [PendSlots-1:0] pend_valid_q;
  logic [PendSlots-1:0][HF_SUB_LINE_W-1:0] pend_line_q;
  logic [Cfg.NumHosts-1:0] host_pend_d;
  logic [Cfg.NumHosts-1:0] host_pend_q;
  logic [Cfg.NumHosts-1:0] host_pend_rd_d;
  logic [Cfg.NumHosts-1:0] host_pend_rd_q;
  logic [Cfg.NumHosts-1:0][PendIdxW-1:0] host_pend_idx_d;
  logic [Cfg.NumHosts-1:0][PendIdxW-1:0] host_pend_idx_q;
  logic pend_free_any;
  logic [PendFfsW-1:0] pend_free_idx;
  logic [Pending-1:0] pend_free_onehot;
  logic pend_insert;
  logic pend_remove;
  logic bg_pend_insert;
  logic bg_pend_remove;

  // Classify the command
  assign host_idx    = HostIdxW'(b_host_i);
  assign host_cmd    = b_valid_i && !b_wbk_i && !b_bg_i && !b_squash_i;
  assign bg_cmd      = b_valid_i && b_bg_i;
  assign req_cmd     = host_cmd || bg_cmd;
  assign req_idx     = bg_cmd ? ReqIdxW'(BgReq) : ReqIdxW'(host_idx);
  assign need_rd     = b_desc_i.opcode inside {HF_OP_RD, HF_OP_WR_PTL};
  assign need_wr     = b_desc_i.opcode inside {HF_OP_WR, HF_OP_WR_PTL};
  assign full_wr     = b_desc_i.opcode == HF_OP_WR;
  assign write_class = need_wr;

  // Compare the line with every matching context
  always_comb begin
    for (int unsigned ctx = 0; ctx < Cfg.RdCtx; ctx++) begin
      rd_hit[ctx] = (rd_line_i[ctx] == b_desc_i.line) &&
                    (write_class ? rd_match_i[ctx] : rd_lock_i[ctx]);
    end
    for (int unsigned ctx = 0; ctx < Cfg.WrCtx; ctx++) begin
      wr_hit[ctx] = (wr_line_i[ctx] == b_desc_i.line) && wr_match_i[ctx];
    end
    // A waiting background request holds every host command to its line
    for (int unsigned idx = 0; idx < PendSlots; idx++) begin
      pend_hit[idx] = pend_valid_q[idx] && (pend_line_q[idx] == b_desc_i.line) &&
                      ((idx == BgPend) ? host_cmd : !write_class);
    end
  end

  // The command issued last cycle is not in the tables yet
  assign prev_hit = c_valid_q && (c_desc_q.line == b_desc_i.line) &&
                    (write_class || c_write_q || c_rmw_q);

  assign conflict = (|rd_hit) || (|wr_hit) || prev_hit;
  assign hold = |pend_hit;

  // Check resources under caps, reserve and output space
  assign res_ok = bg_cmd ? (bg_ok_i && ar_ok_i) :
                  (!need_rd || (rd_ok_i[host_idx] && ar_ok_i)) &&
                  (!need_wr || wr_ok_i[host_idx]) && (!full_wr || wq_ok_i);

  // A scrub never waits for a sparing line that holds its lock behind the
  // watermark. It ends unwritten instead, because it would keep the port from
  // the sparing engine that must move the watermark, and the line has just
  // been rewritten anyway.
  assign bg_yield = bg_cmd && b_kind_i == HF_KIND_SCRUB && (|(wr_hit & wr_held_i));
  assign bg_drop = bg_yield && bg_drop_room_i;

  // Decide
  assign host_issue = host_cmd && !conflict && !hold && res_ok;
  assign bg_issue = bg_cmd && !conflict && !hold && res_ok;
  assign req_issue = host_issue || bg_issue;
  assign park = req_cmd && (conflict || hold) && !bg_yield;
  assign issue_o = host_issue || (b_valid_i && b_wbk_i);
  assign bg_issue_o = bg_issue;
  assign bg_drop_o = bg_drop;
  assign alloc_rd_o = req_issue && need_rd;
  assign alloc_wr_o = req_issue && need_wr;
  assign alloc_bg_o = bg_issue;
  assign use_ar_o = req_issue && need_rd;
  assign use_wq_o = host_issue && full_wr;

  always_comb begin
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      pop_o[host] = host_issue && (b_host_i == HF_HOST_W'(host));
    end
  end

  // Place the line against the watermark and the sparing window
  assign rank = rank_i[b_desc_i.line[HF_SUB_LINE_W-1-:HF_RANK_W]];
  assign rank_line = b_desc_i.line[HF_RANK_LINE_W-1:0];
  assign {below_mark, mark_offset} = {1'b0, rank_line} - {1'b0, rank.watermark};
  assign in_window = !below_mark && mark_offset < HF_RANK_LINE_W'(Cfg.SpareInFlight);
  assign published = rank.window[WinIdxW'(rank_line&HF_RANK_LINE_W'(Cfg.SpareInFlight-1))];

  // Choose the layout from the rank state
  always_comb begin
    layout = '0;
    if (rank.failed) begin
      layout.dev = rank.dev;
      if (rank.spared || below_mark || (in_window && published)) begin
        layout.mode = HF_LAYOUT_SPARED;
      end else begin
        layout.mode = HF_LAYOUT_DEGRADED;
      end
    end
  end

  // Encode a sparing write-back in the spared layout of the failed device
  always_comb begin
    wr_layout = layout;
    if (bg_cmd && b_kind_i == HF_KIND_SPARE && rank.failed) begin
      wr_layout.mode = HF_LAYOUT_SPARED;
      wr_layout.dev  = rank.dev;
    end
  end

  // Load the issue stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_read_q  <= 1'b0;
      c_write_q <= 1'b0;
      c_rmw_q   <= 1'b0;
      c_bg_q    <= 1'b0;
    end else begin
      c_valid_q <= req_issue;
      c_read_q  <= host_issue && b_desc_i.opcode == HF_OP_RD;
      c_write_q <= host_issue && full_wr;
      c_rmw_q   <= req_issue && b_desc_i.opcode == HF_OP_WR_PTL;
      c_bg_q    <= bg_issue;
    end
  end

  // A background sequence runs as a partial write with no host
  always_ff @(posedge clk_i) begin
    if (req_issue) begin
      c_host_q      <= bg_cmd ? '0 : b_host_i;
      c_kind_q      <= bg_cmd ? b_kind_i : HF_KIND_HOST;
      c_demand_q    <= bg_cmd && b_demand_i;
      c_desc_q      <= b_desc_i;
      c_rctx_q      <= rd_free_idx_i;
      c_wctx_q      <= wr_free_idx_i;
      c_layout_q    <= layout;
      c_wr_layout_q <= wr_layout;
    end
  end

  assign c_valid_o     = c_valid_q;
  assign c_read_o      = c_read_q;
  assign c_write_o     = c_write_q;
  assign c_rmw_o       = c_rmw_q;
  assign c_bg_o        = c_bg_q;
  assign c_kind_o      = c_kind_q;
  assign c_demand_o    = c_demand_q;
  assign c_host_o      = c_host_q;
  assign c_desc_o      = c_desc_q;
  assign c_rctx_o      = c_rctx_q;
  assign c_wctx_o      = c_wctx_q;
  assign c_layout_o    = c_layout_q;
  assign c_wr_layout_o = c_wr_layout_q;

  // Remember what the parked head matched, the last command included
  always_comb begin
    park_rd_hit_d = rd_hit;
    park_wr_hit_d = wr_hit;
    if (prev_hit && c_read_q) park_rd_hit_d[c_rctx_q] = 1'b1;
    if (prev_hit && (c_write_q || c_rmw_q)) park_wr_hit_d[c_wctx_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= 1'b0;
      park_req_q   <= '0;
    end else begin
      park_valid_q <= park;
      park_req_q   <= req_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) begin
      park_rd_hit_q   <= park_rd_hit_d;
      park_wr_hit_q   <= park_wr_hit_d;
      park_pend_hit_q <= pend_hit;
    end
  end

  // Pick a target that still holds the line, lock holders first
  assign rd_live   = park_rd_hit_q & rd_match_i;
  assign wr_live   = park_wr_hit_q & wr_match_i;
  assign pend_live = park_pend_hit_q & pend_valid_q;

  // Only the lowest index is needed from these searches
  /* verilator lint_off PINCONNECTEMPTY */
  hf_ffs #(
      .W(Cfg.RdCtx)
  ) u_rd_live_ffs (
      .in_i    (rd_live),
      .valid_o (rd_live_any),
      .idx_o   (rd_live_idx),
      .onehot_o()
  );

  hf_ffs #(
      .W(Cfg.WrCtx)
  ) u_wr_live_ffs (
      .in_i    (wr_live),
      .valid_o (wr_live_any),
      .idx_o   (wr_live_idx),
      .onehot_o()
  );

  hf_ffs #(
      .W(PendSlots)
  ) u_pend_live_ffs (
      .in_i    (pend_live),
      .valid_o (pend_live_any),
      .idx_o   (pend_live_idx),
      .onehot_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Watch each target until it stops holding the line
  always_comb begin
    for (int unsigned req = 0; req < Reqs; req++) begin
      unique case (target_kind_q[req])
        TargetWrite: target_active[req] = wr_match_i[WrIdxW'(target_idx_q[req])];
        TargetPending: target_active[req] = pend_valid_q[PendIdxW'(target_idx_q[req])];
        default: target_active[req] = rd_match_i[RdIdxW'(target_idx_q[req])];
      endcase
    end
  end

  // Park and unpark hosts and the background request
  always_comb begin
    parked_d      = parked_q;
    armed_d       = armed_q;
    target_kind_d = target_kind_q;
    target_idx_d  = target_idx_q;

    for (int unsigned req = 0; req < Reqs; req++) begin
      if (armed_q[req] && !target_active[req]) begin
        parked_d[req] = 1'b0;
        armed_d[req]  = 1'b0;
      end
    end

    if (park_valid_q) begin
      if (wr_live_any) begin
        armed_d[park_req_q]       = 1'b1;
        target_kind_d[park_req_q] = TargetWrite;
        target_idx_d[park_req_q]  = TargetW'(wr_live_idx);
      end else if (rd_live_any) begin
        armed_d[park_req_q]       = 1'b1;
        target_kind_d[park_req_q] = TargetRead;
        target_idx_d[park_req_q]  = TargetW'(rd_live_idx);
      end else if (pend_live_any) begin
        armed_d[park_req_q]       = 1'b1;
        target_kind_d[park_req_q] = TargetPending;
        target_idx_d[park_req_q]  = TargetW'(pend_live_idx);
      end else begin
        parked_d[park_req_q] = 1'b0;
      end
    end

    if (park) begin
      parked_d[req_idx] = 1'b1;
      armed_d[req_idx]  = 1'b0;
    end

    parked_d = parked_d & ~{1'b0, drop_i};
    armed_d  = armed_d & ~{1'b0, drop_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q      <= '0;
      armed_q       <= '0;
      target_kind_q <= {Reqs{TargetRead}};
      target_idx_q  <= '0;
    end else begin
      parked_q      <= parked_d;
      armed_q       <= armed_d;
      target_kind_q <= target_kind_d;
      target_idx_q  <= target_idx_d;
    end
  end

  assign parked_o    = parked_q[Cfg.NumHosts-1:0];
  assign bg_parked_o = parked_q[BgReq];

  // Report the hosts whose head is still being decided here
  always_comb begin
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      hold_o[host] = (host_cmd && host_idx == HostIdxW'(host)) ||
                     (park_valid_q && park_req_q == ReqIdxW'(host));
    end
  end

  // Enter a parked write-class head in the pending list
  // Only a head within its own caps and share enters, because reads held
  // behind a head that its own host keeps from issuing would wait on that host.
  hf_ffs #(
      .W(Pending)
  ) u_pend_free_ffs (
      .in_i    (~pend_valid_q[Pending-1:0]),
      .valid_o (pend_free_any),
      .idx_o   (pend_free_idx),
      .onehot_o(pend_free_onehot)
  );

  assign pend_insert = park && host_cmd && write_class && !host_pend_q[host_idx] &&
                       pend_free_any && (!need_rd || rd_cap_ok_i[host_idx]) &&
                       wr_cap_ok_i[host_idx];
  assign pend_remove = host_issue && host_pend_q[host_idx];

  // The background request has its own place, so it never waits for one
  assign bg_pend_insert = park && bg_cmd && !pend_valid_q[BgPend];
  assign bg_pend_remove = (bg_issue || bg_drop) && pend_valid_q[BgPend];

  always_comb begin
    pend_valid_d    = pend_valid_q;
    host_pend_d     = host_pend_q;
    host_pend_idx_d = host_pend_idx_q;
    host_pend_rd_d  = host_pend_rd_q;
    if (pend_insert) begin
      pend_valid_d              = pend_valid_q | {1'b0, pend_free_onehot};
      host_pend_d[host_idx]     = 1'b1;
      host_pend_idx_d[host_idx] = PendIdxW'(pend_free_idx);
      host_pend_rd_d[host_idx]  = need_rd;
    end
    if (bg_pend_insert) pend_valid_d[BgPend] = 1'b1;
    if (bg_pend_remove) pend_valid_d[BgPend] = 1'b0;
    if (pend_remove) begin
      pend_valid_d[host_pend_idx_q[host_idx]] = 1'b0;
      host_pend_d[host_idx] = 1'b0;
    end

    // Free the pending place of a removed head
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (drop_i[host] && host_pend_q[host]) begin
        pend_valid_d[host_pend_idx_q[host]] = 1'b0;
        host_pend_d[host] = 1'b0;
      end
    end

    // Free the place of a head that its host's caps or share now keep back
    // The share turns with the other hosts' contexts, and a lower cap can be
    // committed, so a head that entered within its limits can stop being
    // issuable while reads of other hosts wait on its place. It enters again
    // when it next parks within its limits.
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (host_pend_q[host] &&
          (!wr_cap_ok_i[host] || (host_pend_rd_q[host] && !rd_cap_ok_i[host]))) begin
        pend_valid_d[host_pend_idx_q[host]] = 1'b0;
        host_pend_d[host] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q    <= '0;
      host_pend_q     <= '0;
      host_pend_idx_q <= '0;
      host_pend_rd_q  <= '0;
    end else begin
      pend_valid_q    <= pend_valid_d;
      host_pend_q     <= host_pend_d;
      host_pend_idx_q <= host_pend_idx_d;
      host_pend_rd_q  <= host_pend_rd_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned idx = 0; idx < Pending; idx++) begin
      if (pend_insert && pend_free_onehot[idx]) pend_line_q[idx] <= b_desc_i.line;
    end
    if (bg_pend_insert) pend_line_q[BgPend] <= b_desc_i.line;
  end

`ifndef SYNTHESIS
  logic [Pending:0] pend_owners;
  always_comb begin
    pend_owners = '0;
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (host_pend_q[host]) pend_owners += (Pending + 1)'(1);
    end
  end

  a_pop_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_o));
  a_issue_not_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_cmd |-> !parked_q[ReqIdxW'(host_idx)]);
  a_issue_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_issue |-> !conflict && !hold);
  a_issue_kind_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {c_read_q, c_write_q, c_rmw_q}
  ) && (c_valid_q == (c_read_q || c_write_q || c_rmw_q)));
  a_armed_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (armed_q & ~parked_q) == '0);
  a_pend_owners :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_owners == (Pending + 1)'($countones(
      pend_valid_q[Pending-1:0]
  )));
  // A pending place never stays with a host whose limits keep its head back
  for (genvar host = 0; host < Cfg.NumHosts; host++) begin : gen_pend_limits
    a_pend_limits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        host_pend_q[host] && (!wr_cap_ok_i[host] || (host_pend_rd_q[host] && !rd_cap_ok_i[host]))
        |=> !host_pend_q[host]);
  end

  a_pend_owner_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pend_remove |-> pend_valid_q[host_pend_idx_q[host_idx]]);
  a_drop_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop_i & hold_o) == '0);
  a_drop_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drop_i));
  a_bg_not_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bg_cmd |-> !parked_q[BgReq]);
  a_bg_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bg_cmd |-> !hold);

  // While the background request waits for its line, no host command issues there, so the
  // contexts it waits for can only leave
  a_bg_line_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pend_valid_q[BgPend] && c_valid_q && !c_bg_q |-> c_desc_q.line != pend_line_q[BgPend]);
  // The arbiter squashes the entry behind a head that did not issue, so a
  // host never gets a younger command past its waiting head
  a_failed_head_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_cmd && !host_issue |=> !(host_cmd && b_host_i == $past(
      b_host_i
  )));
  a_legal_opcode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_cmd |-> b_desc_i.opcode inside {HF_OP_RD, HF_OP_WR, HF_OP_WR_PTL});
`endif

endmodule
