// Port reset progress harness

module hf_fv_reset
  import hf_pkg::*;
#(
    parameter int unsigned RetireW = 5
) (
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

    // Cycles the environment takes to retire the port's work
    input logic [RetireW-1:0] retire_cycles_i
);

  localparam hf_cfg_t Cfg = '{
      NumHosts: 2,
      NumSubch: 1,
      IngressDepth: 2,
      RspCreditMax: 2,
      ErrRspDepth: 2,
      TrkEntries: 4,
      TrkBanks: 2,
      TrkReserved: 1,
      TrkHostMax: 4,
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

  // Cycles from the retirement by the environment to done
  localparam int unsigned DoneLag = Cfg.IngressDepth + 1;
  localparam int unsigned WaitW = $clog2(Cfg.TrkEntries + 1);
  localparam int unsigned ElapsedW = RetireW + 2;

  logic done;
  logic sw_open;
  logic [RetireW-1:0] retire_q;
  logic [WaitW-1:0] waiting_q;
  logic [ElapsedW-1:0] elapsed_q;
  logic window_q;
  logic window;
  logic [ElapsedW-1:0] elapsed;
  logic retired_outside;
  logic settled;
  logic [ElapsedW-1:0] settled_q;

  // Start in reset, then leave it for good
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Pick the retirement time for the whole run
  always_ff @(posedge clk_i) begin
    if (!started_q) retire_q <= retire_cycles_i;
  end

  hf_host_port #(
      .Cfg(Cfg)
  ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_credit_o      (),
      .rsp_valid_o       (),
      .rsp_o             (),
      .rsp_credit_i      (rsp_credit_i),
      .fatal_o           (),
      .port_rst_i        (port_rst_i),
      .port_rst_done_o   (done),
      .port_rst_active_o (),
      .retire_o          (),
      .drain_o           (),
      .enable_i          (enable_i),
      .timeout_prescale_i(timeout_prescale_i),
      .timeout_ticks_i   (timeout_ticks_i),
      .port_rst_req_i    (port_rst_req_i),
      .port_rst_drain_i  (port_rst_drain_i),
      .pipe_valid_o      (),
      .pipe_o            (),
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
      .err_ready_o       (),
      .sw_open_o         (sw_open),
      .sw_match_i        (sw_match_i),
      .sw_rsp_valid_i    (sw_rsp_valid_i),
      .sw_rsp_i          (sw_rsp_i),
      .rsp_back_o        ()
  );

  // Count the requests bound at the port and not yet answered by the switch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_q + WaitW'(bind_valid_i) - WaitW'(sw_rsp_valid_i);
    end
  end

  // Count the cycles since the port entered reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q  <= 1'b0;
      elapsed_q <= '0;
    end else if (u_port.rst_enter) begin
      window_q  <= 1'b1;
      elapsed_q <= ElapsedW'(1);
    end else if (!u_port.rst_active_q) begin
      window_q <= 1'b0;
    end else if (elapsed_q != '1) begin
      elapsed_q <= elapsed_q + ElapsedW'(1);
    end
  end

  // Count the cycle of entry as cycle 0
  assign window = u_port.rst_enter || window_q;
  assign elapsed = u_port.rst_enter ? '0 : elapsed_q;

  // Nothing of the port is left outside and nothing new arrives
  assign retired_outside = waiting_q == '0 && u_port.commit_q == '0 && !bind_valid_i &&
                           !sw_match_i && !sw_rsp_valid_i && pipe_idle_i && pipe_ready_i;

  // Count the settled cycles as the unit assertion does
  assign settled = u_port.rst_active_q &&
                   32'(u_port.u_contain.waiting_q) == 32'(u_port.rsp_back_q) &&
                   u_port.commit_q == '0 && !bind_valid_i && !sw_match_i && !sw_rsp_valid_i &&
                   pipe_idle_i && pipe_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (!settled) begin
      settled_q <= '0;
    end else if (32'(settled_q) < DoneLag) begin
      settled_q <= settled_q + ElapsedW'(1);
    end
  end

  // Keep the tracker and switch rules, and retire within the chosen time
  always_comb begin
    if (rst_ni) begin
      assume (!sw_match_i || sw_open);
      assume (!sw_rsp_valid_i ||
              (32'(u_port.commit_q) > 32'(u_port.sw_valid_q) && waiting_q != '0));
      assume (!bind_valid_i || waiting_q != WaitW'(Cfg.TrkEntries));
      if (window && elapsed >= ElapsedW'(retire_q)) assume (retired_outside);
    end
  end

  // Hold the invariant that makes the proof inductive
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      h_waiting : assert (u_port.u_contain.waiting_q == waiting_q + WaitW'(u_port.rsp_back_q));
    end
  end

  // Check that done rises within the retirement time and the lag
  always_ff @(posedge clk_i) begin
    if (rst_ni && window && u_port.rst_active_q) begin
      a_done_bound : assert (done || 32'(elapsed) < 32'(retire_q) + DoneLag);
    end
    if (rst_ni) begin
      a_done_lag : assert (done || 32'(settled_q) != DoneLag);
    end
  end

  // Show that the bound is exact and that work can be outside at entry
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_done_last :
      cover (window && u_port.rst_active_q && !done && retire_q != '0 &&
             32'(elapsed) == 32'(retire_q) + DoneLag - 1);
      c_settled_last : cover (32'(settled_q) == DoneLag - 1 && !done);
      c_waiting_at_enter : cover (u_port.rst_enter && waiting_q == WaitW'(2));
    end
  end

endmodule
