// Scheduler arbitration stage

module hf_sched_arb
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the QoS classes and weights are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input hf_rt_cfg_t rt_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Queue fronts and host state
    input logic     [Cfg.NumHosts-1:0][1:0] front_valid_i,
    input hf_desc_t [Cfg.NumHosts-1:0][1:0] front_i,
    input logic     [Cfg.NumHosts-1:0]      parked_i,
    input logic     [Cfg.NumHosts-1:0]      rd_ok_i,
    input logic     [Cfg.NumHosts-1:0]      wr_ok_i,

    // Output space
    input logic ar_ok_i,
    input logic wq_ok_i,

    // Write-backs
    input  logic wbk_valid_i,
    input  logic wbk_room_i,
    output logic wbk_take_o,

    // Background requests
    input  logic                           bg_valid_i,
    input  hf_bg_req_t                     bg_i,
    output logic                           bg_ready_o,
    input  logic                           bg_parked_i,
    input  logic                           bg_ok_i,
    input  logic                           bg_issue_i,
    output logic                           bg_wait_o,
    output logic       [HF_SUB_LINE_W-1:0] bg_line_o,

    // Decision of the check stage in this cycle
    input logic b_issue_i,

    // Check stage registers
    output logic                     b_valid_o,
    output logic                     b_wbk_o,
    output logic                     b_bg_o,
    output hf_kind_e                 b_kind_o,
    output logic                     b_demand_o,
    output logic                     b_squash_o,
    output logic     [HF_HOST_W-1:0] b_host_o,
    output hf_desc_t                 b_desc_o
);

  localparam int unsigned HostIdxW = (Cfg.NumHosts > 1) ? $clog2(Cfg.NumHosts) : 1;

  logic b_valid_q;
  logic b_wbk_q;
  logic b_bg_q;
  hf_kind_e b_kind_q;
  logic b_demand_q;
  logic b_squash_q;
  logic [HF_HOST_W-1:0] b_host_q;
  hf_desc_t b_desc_q;
  logic b_live;

  logic squash_d;
  logic [Cfg.NumHosts-1:0] cand_second_d;
  logic [Cfg.NumHosts-1:0] cand_second_q;
  logic [Cfg.NumHosts-1:0] cand_valid;
  hf_desc_t [Cfg.NumHosts-1:0] cand;
  logic [Cfg.NumHosts-1:0] eligible;
  logic [Cfg.NumHosts-1:0][HF_WEIGHT_W-1:0] weight;

  logic [Cfg.NumHosts-1:0] gnt;
  logic [HostIdxW-1:0] gnt_idx;
  logic gnt_valid;
  logic host_take;
  hf_desc_t winner;

  // Background slot
  logic bg_valid_d;
  logic bg_valid_q;
  logic bg_ready_q;
  hf_bg_req_t bg_q;
  logic bg_eligible;
  logic bg_take;
  hf_desc_t bg_desc;

  // A live host command sits in the check stage
  assign b_live = b_valid_q && !b_wbk_q && !b_bg_q && !b_squash_q;

  // Offer the entry behind the head while the head is being checked
  always_comb begin
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      cand_valid[host] = front_valid_i[host][cand_second_q[host]];
      cand[host]       = front_i[host][cand_second_q[host]];
    end
  end

  // Filter heads that cannot issue now
  always_comb begin
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      logic need_rd;
      logic need_wr;
      logic full_wr;
      need_rd = cand[host].opcode inside {HF_OP_RD, HF_OP_WR_PTL};
      need_wr = cand[host].opcode inside {HF_OP_WR, HF_OP_WR_PTL};
      full_wr = cand[host].opcode == HF_OP_WR;
      eligible[host] = cand_valid[host] && !parked_i[host] &&
                       (!need_rd || (rd_ok_i[host] && ar_ok_i)) &&
                       (!need_wr || wr_ok_i[host]) && (!full_wr || wq_ok_i);
      weight[host] = rt_cfg_i.class_weight[rt_cfg_i.qos_class[host]];
    end
  end

  // Hold one background request until it issues
  // Ready is registered and low in reset, so nothing is taken then.
  assign bg_valid_d = (bg_valid_q && !bg_issue_i) || (bg_valid_i && bg_ready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_valid_q <= 1'b0;
      bg_ready_q <= 1'b0;
    end else begin
      bg_valid_q <= bg_valid_d;
      bg_ready_q <= !bg_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bg_valid_i && bg_ready_q) bg_q <= bg_i;
  end

  assign bg_ready_o  = bg_ready_q;
  assign bg_wait_o   = bg_valid_q;
  assign bg_line_o   = bg_q.line;

  // Offer the background request unless it is being checked or parked
  assign bg_eligible = bg_valid_q && !(b_valid_q && b_bg_q) && !bg_parked_i && bg_ok_i && ar_ok_i;

  always_comb begin
    bg_desc        = '0;
    bg_desc.opcode = HF_OP_WR_PTL;
    bg_desc.line   = bg_q.line;
  end

  // Write-backs win outright, then the background request, then the hosts
  assign wbk_take_o = wbk_valid_i && wbk_room_i;
  assign bg_take    = bg_eligible && !wbk_take_o;
  assign host_take  = gnt_valid && !wbk_take_o && !bg_take;

  hf_wrr_arb #(
      .N      (Cfg.NumHosts),
      .WeightW(HF_WEIGHT_W)
  ) u_wrr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .weight_i (weight),
      .take_i   (host_take),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (gnt_valid)
  );

  // Select the winning descriptor
  always_comb begin
    winner = '0;
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (gnt[host]) winner |= cand[host];
    end
  end

  // Load the check stage
  // The entry behind a head that fails its check must not pass it, so it is
  // squashed in the check stage. The host of a live command is flagged here
  // already, which keeps the compare off the next arbitration.
  assign squash_d = host_take && b_live && !b_issue_i && (b_host_q == HF_HOST_W'(gnt_idx));
  assign cand_second_d = (host_take && !squash_d) ? gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q     <= 1'b0;
      b_wbk_q       <= 1'b0;
      b_bg_q        <= 1'b0;
      b_squash_q    <= 1'b0;
      b_host_q      <= '0;
      cand_second_q <= '0;
    end else begin
      b_valid_q     <= wbk_take_o || bg_take || host_take;
      b_wbk_q       <= wbk_take_o;
      b_bg_q        <= bg_take;
      b_squash_q    <= squash_d;
      b_host_q      <= HF_HOST_W'(gnt_idx);
      cand_second_q <= cand_second_d;
    end
  end

  always_ff @(posedge clk_i) begin
    b_desc_q   <= bg_take ? bg_desc : winner;
    b_kind_q   <= bg_q.kind;
    b_demand_q <= bg_q.demand;
  end

  assign b_valid_o  = b_valid_q;
  assign b_wbk_o    = b_wbk_q;
  assign b_bg_o     = b_bg_q;
  assign b_kind_o   = b_kind_q;
  assign b_demand_o = b_demand_q;
  assign b_squash_o = b_squash_q;
  assign b_host_o   = b_host_q;
  assign b_desc_o   = b_desc_q;

`ifndef SYNTHESIS
  a_one_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {wbk_take_o, bg_take, host_take}
  ));
  a_bg_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bg_valid_i && bg_ready_o |-> bg_i.kind inside {HF_KIND_SCRUB, HF_KIND_SPARE});
  a_bg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bg_valid_q && !bg_issue_i |=> $stable(
      bg_q
  ));
  a_bg_issue_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bg_issue_i |-> bg_valid_q && b_valid_q && b_bg_q);
  a_bg_resources :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bg_take |-> bg_ok_i && ar_ok_i && !bg_parked_i);
  a_take_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_take |-> eligible[gnt_idx]);
  a_take_not_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_take |-> !parked_i[gnt_idx]);
  a_second_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_second_q == (b_live ? Cfg.NumHosts'(1) << b_host_q : '0));
  a_squash_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_squash_q |-> b_valid_q && !b_wbk_q);

  // Bounded wait of a ready head. While both front entries of a host can
  // issue and neither a write-back nor the background request is taken, every
  // other host can hold the grant for at most one run of its weight.
  localparam int unsigned HeadWaitBound = (Cfg.NumHosts - 1) * ((1 << HF_WEIGHT_W) - 1) + 1;
  for (genvar host = 0; host < Cfg.NumHosts; host++) begin : gen_wait_check
    logic head_ready;
    logic [7:0] head_wait_q;

    assign head_ready = front_valid_i[host] == 2'b11 && !parked_i[host] && rd_ok_i[host] &&
                        wr_ok_i[host] && ar_ok_i && wq_ok_i && !wbk_take_o && !bg_take;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) head_wait_q <= '0;
      else if (!head_ready || (b_valid_q && !b_wbk_q && !b_bg_q && b_host_q == HF_HOST_W'(host)))
        head_wait_q <= '0;
      else if (head_wait_q != '1) head_wait_q <= head_wait_q + 8'd1;
    end

    a_head_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(head_wait_q) <= HeadWaitBound);
  end
`endif

endmodule
