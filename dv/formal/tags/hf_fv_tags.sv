// Host port tag harness

module hf_fv_tags
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Host link, free in every cycle
    input logic                            req_valid_i,
    input hf_host_req_t                    req_i,
    input logic                            rsp_credit_i,
    input logic                            port_rst_i,
    input logic                            port_rst_req_i,
    input logic                            port_rst_drain_i,
    input logic                            enable_i,
    input logic         [HF_TIMEOUT_W-1:0] timeout_prescale_i,
    input logic         [HF_TIMEOUT_W-1:0] timeout_ticks_i,

    // Pipeline, allocation and switch, free under the rules below
    input logic                         pipe_ready_i,
    input logic                         pipe_idle_i,
    input logic        [  HF_TAG_W-1:0] chk_tag_i,
    input logic                         bind_valid_i,
    input logic        [  HF_TAG_W-1:0] bind_tag_i,
    input logic        [  HF_GEN_W-1:0] bind_gen_i,
    input logic        [HF_ENTRY_W-1:0] bind_entry_i,
    input logic                         err_valid_i,
    input hf_err_rsp_t                  err_i,
    input logic                         sw_match_i,
    input logic                         sw_rsp_valid_i,
    input hf_int_rsp_t                  sw_rsp_i,

    // Copies of the watched tag that the environment answers or drops
    input logic                bind_copy_i,
    input logic                err_copy_i,
    input logic                rsp_copy_i,
    input logic [         1:0] drop_copy_i,
    input logic [HF_TAG_W-1:0] watch_tag_i
);

  localparam hf_cfg_t Cfg = '{
      NumHosts: 2,
      NumSubch: 1,
      IngressDepth: 2,
      RspCreditMax: 2,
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
      ScrubEn: 1'b0,
      SparingEn: 1'b0,
      ExtentMgrEn: 1'b0,
      KeyIds: HF_CFG_DEFAULT.KeyIds,
      EncryptEn: 1'b0
  };
  localparam int unsigned Copies = 2;

  logic req_credit;
  logic rsp_valid;
  hf_host_rsp_t rsp;
  logic pipe_valid;
  hf_pipe_t pipe;
  logic err_ready;
  logic sw_open;

  logic [HF_TAG_W-1:0] watch_q;
  logic outstanding_q;
  logic [1:0] accepts_q;
  logic accept_watch;
  logic rsp_watch;
  logic pop_watch;
  logic bind_watch;
  logic err_watch;
  logic sw_watch;
  logic [1:0] local_slot_live;
  logic [1:0] local_watch;
  logic timeout_head_watch;
  logic [2:0] waiting;

  // Copies of the watched tag between the ingress pop and their answer
  logic [Copies-1:0] copy_valid_q;
  logic [Copies-1:0] copy_bound_q;
  logic [Copies-1:0][HF_GEN_W-1:0] copy_gen_q;
  logic [Copies-1:0][HF_ENTRY_W-1:0] copy_entry_q;

  // Start in reset, then leave it for good
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Pick the watched tag for the whole run
  always_ff @(posedge clk_i) begin
    if (!started_q) watch_q <= watch_tag_i;
  end

  hf_host_port #(
      .Cfg(Cfg)
  ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_credit_o      (req_credit),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .rsp_credit_i      (rsp_credit_i),
      .fatal_o           (),
      .port_rst_i        (port_rst_i),
      .port_rst_done_o   (),
      .port_rst_active_o (),
      .retire_o          (),
      .drain_o           (),
      .enable_i          (enable_i),
      .timeout_prescale_i(timeout_prescale_i),
      .timeout_ticks_i   (timeout_ticks_i),
      .port_rst_req_i    (port_rst_req_i),
      .port_rst_drain_i  (port_rst_drain_i),
      .pipe_valid_o      (pipe_valid),
      .pipe_o            (pipe),
      .pipe_ready_i      (pipe_ready_i),
      .pipe_idle_i       (pipe_idle_i),
      .chk_tag_i         (chk_tag_i),
      .chk_gen_o         (),
      .chk_busy_o        (),
      .bind_valid_i      (bind_valid_i),
      .bind_tag_i        (bind_tag_i),
      .bind_gen_i        (bind_gen_i),
      .bind_entry_i      (bind_entry_i),
      .err_valid_i       (err_valid_i),
      .err_i             (err_i),
      .err_ready_o       (err_ready),
      .sw_open_o         (sw_open),
      .sw_match_i        (sw_match_i),
      .sw_rsp_valid_i    (sw_rsp_valid_i),
      .sw_rsp_i          (sw_rsp_i),
      .rsp_back_o        ()
  );

  assign accept_watch = u_port.acc_fire && u_port.req_q.tag == watch_q;
  assign rsp_watch = rsp_valid && rsp.tag == watch_q;
  assign pop_watch = pipe_valid && pipe_ready_i && pipe.tag == watch_q;
  assign bind_watch = bind_valid_i && bind_tag_i == watch_q;
  assign err_watch = err_valid_i && err_i.tag == watch_q;
  assign sw_watch = sw_rsp_valid_i && sw_rsp_i.tag == watch_q;

  // Keep the switch rules and answer each copy of the watched tag once
  always_comb begin
    if (rst_ni) begin
      assume (!sw_match_i || sw_open);
      assume (!sw_rsp_valid_i || 32'(u_port.commit_q) > 32'(u_port.sw_valid_q));
      if (bind_watch) begin
        assume (copy_valid_q[bind_copy_i] && !copy_bound_q[bind_copy_i]);
        assume (copy_gen_q[bind_copy_i] == bind_gen_i);
      end
      if (err_watch) begin
        assume (copy_valid_q[err_copy_i] && !copy_bound_q[err_copy_i]);
        assume (copy_gen_q[err_copy_i] == err_i.gen);
        assume (!bind_watch || bind_copy_i != err_copy_i);
      end
      if (sw_watch) begin
        assume (copy_valid_q[rsp_copy_i] && copy_bound_q[rsp_copy_i]);
        assume (copy_gen_q[rsp_copy_i] == sw_rsp_i.gen);
        assume (copy_entry_q[rsp_copy_i] == sw_rsp_i.entry);
      end
    end
  end

  // Follow the copies. A new copy takes the lowest free slot, and a copy that
  // finds no slot is dropped, as a stale request would be.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
      copy_bound_q <= '0;
    end else begin
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        if (drop_copy_i[copy]) copy_valid_q[copy] <= 1'b0;
      end
      if (bind_watch) begin
        copy_bound_q[bind_copy_i] <= 1'b1;
        copy_entry_q[bind_copy_i] <= bind_entry_i;
      end
      if (err_watch && err_ready) copy_valid_q[err_copy_i] <= 1'b0;
      if (sw_watch) copy_valid_q[rsp_copy_i] <= 1'b0;
      if (pop_watch && !copy_valid_q[0]) begin
        copy_valid_q[0] <= 1'b1;
        copy_bound_q[0] <= 1'b0;
        copy_gen_q[0]   <= pipe.gen;
      end else if (pop_watch && !copy_valid_q[1]) begin
        copy_valid_q[1] <= 1'b1;
        copy_bound_q[1] <= 1'b0;
        copy_gen_q[1]   <= pipe.gen;
      end
    end
  end

  // Follow the watched tag as the host sees it. The host drops it when it
  // sees the port reset request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      accepts_q     <= '0;
    end else begin
      outstanding_q <= accept_watch || (outstanding_q && !rsp_watch && !u_port.rst_request);
      if (accept_watch && accepts_q != '1) accepts_q <= accepts_q + 2'd1;
    end
  end

  // Count the places where the watched tag waits for a local response
  always_comb begin
    local_slot_live[0] = u_port.u_local.count_q == 2'd2 ||
                         (u_port.u_local.count_q == 2'd1 && u_port.u_local.rd_ptr_q == 1'b0);
    local_slot_live[1] = u_port.u_local.count_q == 2'd2 ||
                         (u_port.u_local.count_q == 2'd1 && u_port.u_local.rd_ptr_q == 1'b1);
    local_watch[0] = local_slot_live[0] && u_port.u_local.mem_q[0].tag == watch_q;
    local_watch[1] = local_slot_live[1] && u_port.u_local.mem_q[1].tag == watch_q;
    timeout_head_watch = u_port.timeout_head_valid_q && u_port.timeout_head_tag_q == watch_q;
    waiting = 3'(local_watch[0]) + 3'(local_watch[1]) + 3'(timeout_head_watch) +
              3'(u_port.u_tags.timeout_wait_q[watch_q]);
  end

  // Hold the invariants that make the proof inductive
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      h_fatal_active : assert (!(u_port.u_contain.fatal_q && u_port.u_contain.active_q));
      h_reset_free :
      assert (!u_port.u_contain.active_q || (!u_port.u_tags.tag_busy_q[watch_q] && !outstanding_q));
      h_local_count : assert (u_port.u_local.count_q <= 2'd2);
      h_local_ptr :
      assert (u_port.u_local.wr_ptr_q == (u_port.u_local.rd_ptr_q ^ u_port.u_local.count_q[0]));
      h_busy_outstanding :
      assert (!u_port.u_tags.tag_busy_q[watch_q] || (outstanding_q && !rsp_watch));
      h_pend_busy :
      assert (!u_port.u_tags.tag_pend_q[watch_q] || u_port.u_tags.tag_busy_q[watch_q]);
      h_bound_live :
      assert (!u_port.u_tags.tag_bound_q[watch_q] ||
              (u_port.u_tags.tag_busy_q[watch_q] && !u_port.u_tags.tag_pend_q[watch_q]));
      h_one_waiting : assert (waiting <= 3'd1);
      h_waiting_pend : assert ((waiting == 3'd1) == u_port.u_tags.tag_pend_q[watch_q]);
    end
  end

  // Check one response per accepted request, and that the table holds the tag until then
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_rsp_outstanding : assert (!rsp_watch || outstanding_q);
      a_tag_held :
      assert (!outstanding_q || rsp_watch || u_port.retire_q || u_port.u_tags.tag_busy_q[watch_q]);
    end
  end

  // Show every kind of answer, a reset that drops the tag and a reused tag
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_switch_rsp : cover (rsp_watch && rsp.status == HF_ST_OK);
      c_error_rsp : cover (rsp_watch && rsp.status == HF_ST_PERM_ERR);
      c_timeout_rsp : cover (rsp_watch && rsp.status == HF_ST_TIMEOUT);
      c_reset_drop : cover (outstanding_q && u_port.rst_request);
      c_reuse : cover (accept_watch && accepts_q == 2'd1);
    end
  end

endmodule
