// Queue head progress harness

module hf_fv_progress
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue fronts and resources, free in every cycle
    input logic [1:0][1:0] front_valid_i,
    input logic [1:0][1:0] front_op_i,
    input logic [1:0] parked_i,
    input logic [1:0] rd_ok_i,
    input logic [1:0] wr_ok_i,
    input logic ar_ok_i,
    input logic wq_ok_i,
    input logic wbk_valid_i,
    input logic wbk_room_i,
    input logic bg_valid_i,
    input logic bg_parked_i,
    input logic bg_ok_i,
    input logic bg_issue_i,
    input logic b_issue_i,
    input logic [1:0][HF_WEIGHT_W-1:0] weight_i
);

  localparam hf_cfg_t Cfg = '{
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
      RdCtx: 4,
      WrCtx: 4,
      RdCtxHostCap: 3,
      WrCtxHostCap: 3,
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

  // The other host can hold the grant for 15 takes, and the check stage
  // register adds a cycle
  localparam int unsigned WaitBound = (1 << HF_WEIGHT_W);

  hf_rt_cfg_t rt_cfg;
  hf_desc_t [1:0][1:0] front;
  hf_bg_req_t bg;
  logic wbk_take;
  logic bg_ready;
  logic bg_wait;
  logic b_valid;
  logic b_wbk;
  logic b_bg;
  hf_kind_e b_kind;
  logic b_squash;
  logic [HF_HOST_W-1:0] b_host;
  hf_desc_t b_desc;
  logic [1:0][HF_WEIGHT_W-1:0] weight_q;
  logic ready_to_go;
  logic [4:0] wait_q;

  // Start in reset, then leave it for good
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Take one weight per host for the whole run
  always_ff @(posedge clk_i) begin
    if (!started_q) weight_q <= weight_i;
  end

  always_comb begin
    rt_cfg = '0;
    rt_cfg.qos_class[0] = HF_QOS_W'(0);
    rt_cfg.qos_class[1] = HF_QOS_W'(1);
    rt_cfg.class_weight[0] = weight_q[0];
    rt_cfg.class_weight[1] = weight_q[1];
    for (int unsigned host = 0; host < 2; host++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        front[host][k] = '0;
        front[host][k].opcode = (front_op_i[host][k] == 2'd1) ? HF_OP_WR :
                                (front_op_i[host][k] == 2'd2) ? HF_OP_WR_PTL : HF_OP_RD;
        front[host][k].host = HF_HOST_W'(host);
      end
    end
    bg = '0;
    bg.kind = HF_KIND_SCRUB;
  end

  // Keep the queue fronts in order and the background rules of the check stage
  always_comb begin
    assume (!front_valid_i[0][1] || front_valid_i[0][0]);
    assume (!front_valid_i[1][1] || front_valid_i[1][0]);
    if (bg_issue_i) assume (bg_wait && b_valid && b_bg);
  end

  hf_sched_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rt_cfg_i     (rt_cfg),
      .front_valid_i(front_valid_i),
      .front_i      (front),
      .parked_i     (parked_i),
      .rd_ok_i      (rd_ok_i),
      .wr_ok_i      (wr_ok_i),
      .ar_ok_i      (ar_ok_i),
      .wq_ok_i      (wq_ok_i),
      .wbk_valid_i  (wbk_valid_i),
      .wbk_room_i   (wbk_room_i),
      .wbk_take_o   (wbk_take),
      .bg_valid_i   (bg_valid_i),
      .bg_i         (bg),
      .bg_ready_o   (bg_ready),
      .bg_parked_i  (bg_parked_i),
      .bg_ok_i      (bg_ok_i),
      .bg_issue_i   (bg_issue_i),
      .bg_wait_o    (bg_wait),
      .bg_line_o    (),
      .b_issue_i    (b_issue_i),
      .b_valid_o    (b_valid),
      .b_wbk_o      (b_wbk),
      .b_bg_o       (b_bg),
      .b_kind_o     (b_kind),
      .b_squash_o   (b_squash),
      .b_host_o     (b_host),
      .b_desc_o     (b_desc)
  );

  // Host 0 is ready to go when both front entries can issue and nothing
  // outranks the hosts
  assign ready_to_go = front_valid_i[0] == 2'b11 && !parked_i[0] && rd_ok_i[0] && wr_ok_i[0] &&
                       ar_ok_i && wq_ok_i && !wbk_take && !(bg_wait && !(b_valid && b_bg) &&
                       !bg_parked_i && bg_ok_i);

  // Count the cycles host 0 waits while ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!ready_to_go || (b_valid && !b_wbk && !b_bg && b_host == '0)) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 5'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_head_taken : assert (32'(wait_q) <= WaitBound);
    end
  end

  // Show that the bound is reached
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_bound_reached : cover (32'(wait_q) == WaitBound);
    end
  end

endmodule
