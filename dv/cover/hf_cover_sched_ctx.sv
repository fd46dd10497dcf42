// Scheduler context share cover points

module hf_cover_sched_ctx
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    parameter int unsigned RdCntW = 8,
    parameter int unsigned WrCntW = 7
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [Cfg.NumHosts-1:0]             rd_cap_ok_i,
    input logic [Cfg.NumHosts-1:0]             wr_cap_ok_i,
    input logic [Cfg.NumHosts-1:0]             rd_share_ok_i,
    input logic [Cfg.NumHosts-1:0]             wr_share_ok_i,
    input logic [Cfg.NumHosts-1:0]             host_open_i,
    input logic                                alloc_rd_i,
    input logic                                alloc_wr_i,
    input logic [   HF_HOST_W-1:0]             alloc_host_i,
    input logic [Cfg.NumHosts-1:0][RdCntW-1:0] rd_count_i,
    input logic [Cfg.NumHosts-1:0][WrCntW-1:0] wr_count_i,
    input logic [Cfg.NumHosts-1:0][WrCntW-1:0] wr_owed_i
);

  localparam int unsigned RdKeep = hf_rd_ctx_host_keep(Cfg);
  localparam int unsigned WrKeep = hf_wr_ctx_host_keep(Cfg);
  localparam int unsigned WrHostMax = hf_wr_ctx_host_max(Cfg);

  logic rd_refused;
  logic wr_refused;
  logic rd_kept_alloc;
  logic wr_kept_alloc;
  logic rd_closed_refused;
  logic wr_closed_refused;
  logic owed_full;

  // Hosts whose own limits allow a context that the share refuses
  assign rd_refused = (rd_cap_ok_i & ~rd_share_ok_i) != '0;
  assign wr_refused = (wr_cap_ok_i & ~wr_share_ok_i) != '0;

  // Allocations of a host still below its kept count
  always_comb begin
    rd_kept_alloc = 1'b0;
    wr_kept_alloc = 1'b0;
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (alloc_host_i == HF_HOST_W'(host)) begin
        rd_kept_alloc = alloc_rd_i && 32'(rd_count_i[host]) < RdKeep;
        wr_kept_alloc = alloc_wr_i && 32'(wr_count_i[host]) < WrKeep;
      end
    end
  end

  // Closed hosts at or beyond their kept count that the share holds back
  always_comb begin
    rd_closed_refused = 1'b0;
    wr_closed_refused = 1'b0;
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (!host_open_i[host] && rd_cap_ok_i[host] && !rd_share_ok_i[host] &&
          32'(rd_count_i[host]) >= RdKeep) begin
        rd_closed_refused = 1'b1;
      end
      if (!host_open_i[host] && wr_cap_ok_i[host] && !wr_share_ok_i[host] &&
          32'(wr_count_i[host]) >= WrKeep) begin
        wr_closed_refused = 1'b1;
      end
    end
  end

  // Hosts owed the most writes while fewer than their kept contexts are busy
  always_comb begin
    owed_full = 1'b0;
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (32'(wr_owed_i[host]) == WrHostMax && 32'(wr_count_i[host]) < WrKeep) owed_full = 1'b1;
    end
  end

  share_refuses :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_refused || wr_refused);
  kept_context_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_kept_alloc && rd_refused) || (wr_kept_alloc && wr_refused));
  closed_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_closed_refused || wr_closed_refused);
  owed_full_kept_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) owed_full);

endmodule
