// Response switch

module hf_rsp_switch
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Requests from the return buffers and open hosts
    input logic [Cfg.NumSubch-1:0][Cfg.NumHosts-1:0] req_i,
    input logic [Cfg.NumHosts-1:0]                   host_open_i,

    // Match of this cycle
    output logic [Cfg.NumSubch-1:0]                gnt_valid_o,
    output logic [Cfg.NumSubch-1:0][HF_HOST_W-1:0] gnt_host_o,
    output logic [Cfg.NumHosts-1:0]                match_o,

    // Responses routed to their hosts
    input  logic        [Cfg.NumSubch-1:0] rsp_valid_i,
    input  hf_int_rsp_t [Cfg.NumSubch-1:0] rsp_i,
    output logic        [Cfg.NumHosts-1:0] host_rsp_valid_o,
    output hf_int_rsp_t [Cfg.NumHosts-1:0] host_rsp_o
);

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned HostIdxW = (NumHosts > 1) ? $clog2(NumHosts) : 1;
  localparam int unsigned SubchIdxW = (NumSubch > 1) ? $clog2(NumSubch) : 1;

  // Grant phase, one pointer over hosts per subchannel
  logic [NumSubch-1:0][NumHosts-1:0] offer;
  logic [NumSubch-1:0][NumHosts-1:0] offer_onehot;
  logic [NumSubch-1:0][HostIdxW-1:0] offer_idx;
  // A grant is seen through its one-hot vector
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSubch-1:0] offer_valid;
  logic [NumHosts-1:0][SubchIdxW-1:0] accept_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept phase, one pointer over subchannels per host
  logic [NumHosts-1:0][NumSubch-1:0] offered;
  logic [NumHosts-1:0][NumSubch-1:0] accept_onehot;
  logic [NumHosts-1:0] accept_valid;
  logic [NumSubch-1:0] accepted;

  // Response routing
  logic [NumHosts-1:0][NumSubch-1:0] route;
  logic [NumHosts-1:0] host_rsp_valid_d;
  hf_int_rsp_t [NumHosts-1:0] host_rsp_d;
  logic [NumHosts-1:0] host_rsp_valid_q;
  hf_int_rsp_t [NumHosts-1:0] host_rsp_q;

  // Offer each subchannel's request to one open host
  for (genvar s = 0; s < NumSubch; s++) begin : gen_grant
    assign offer[s] = req_i[s] & host_open_i;

    hf_rr_arb #(
        .N(NumHosts)
    ) u_grant_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (offer[s]),
        .take_i   (accepted[s]),
        .gnt_o    (offer_onehot[s]),
        .gnt_idx_o(offer_idx[s]),
        .valid_o  (offer_valid[s])
    );

    assign gnt_valid_o[s] = accepted[s];
    assign gnt_host_o[s]  = HF_HOST_W'(offer_idx[s]);
  end

  // Let each host accept one offer
  for (genvar h = 0; h < NumHosts; h++) begin : gen_accept
    for (genvar s = 0; s < NumSubch; s++) begin : gen_col
      assign offered[h][s] = offer_onehot[s][h];
    end

    hf_rr_arb #(
        .N(NumSubch)
    ) u_accept_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (offered[h]),
        .take_i   (accept_valid[h]),
        .gnt_o    (accept_onehot[h]),
        .gnt_idx_o(accept_idx[h]),
        .valid_o  (accept_valid[h])
    );

    assign match_o[h] = accept_valid[h];
  end

  always_comb begin
    accepted = '0;
    for (int unsigned h = 0; h < NumHosts; h++) accepted |= accept_onehot[h];
  end

  // Route every response to its host
  always_comb begin
    route            = '0;
    host_rsp_valid_d = '0;
    host_rsp_d       = '0;
    for (int unsigned h = 0; h < NumHosts; h++) begin
      for (int unsigned s = 0; s < NumSubch; s++) begin
        route[h][s] = rsp_valid_i[s] && rsp_i[s].host == HF_HOST_W'(h);
        if (route[h][s]) host_rsp_d[h] = rsp_i[s];
      end
      host_rsp_valid_d[h] = route[h] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) host_rsp_valid_q <= '0;
    else host_rsp_valid_q <= host_rsp_valid_d;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < NumHosts; h++) begin
      if (host_rsp_valid_d[h]) host_rsp_q[h] <= host_rsp_d[h];
    end
  end

  assign host_rsp_valid_o = host_rsp_valid_q;
  assign host_rsp_o = host_rsp_q;

`ifndef SYNTHESIS
  logic [NumHosts-1:0][NumSubch-1:0] match_matrix;
  logic [NumHosts-1:0][NumSubch-1:0] requested;

  always_comb begin
    match_matrix = '0;
    requested    = '0;
    for (int unsigned s = 0; s < NumSubch; s++) begin
      for (int unsigned h = 0; h < NumHosts; h++) begin
        match_matrix[h][s] = gnt_valid_o[s] && gnt_host_o[s] == HF_HOST_W'(h);
        requested[h][s]    = req_i[s][h] && host_open_i[h];
      end
    end
  end

  initial begin
    assert (NumHosts <= HF_MAX_HOSTS && NumSubch <= HF_MAX_SUBCH)
    else $fatal(1, "hf_rsp_switch size above the block limits");
  end

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i, host_open_i, rsp_valid_i}
  ));

  // Each match is a requested pair of an open host, each side used once
  for (genvar s = 0; s < NumSubch; s++) begin : gen_check_subch
    a_gnt_host :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     gnt_valid_o[s] |-> 32'(gnt_host_o[s]) < NumHosts);
    a_rsp_host :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rsp_valid_i[s] |-> 32'(rsp_i[s].host) < NumHosts);
  end

  for (genvar h = 0; h < NumHosts; h++) begin : gen_check_host
    a_match_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     match_o[h] |-> (match_matrix[h] & ~requested[h]) == '0);
    a_match_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match_matrix[h]));
    a_match_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) match_o[h] == (match_matrix[h] != '0));
    a_one_rsp :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(route[h]));
  end
`endif

endmodule
