// Tracker cover points

module hf_cover_tracker
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    parameter int unsigned CountW = 9
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [Cfg.NumHosts-1:0][CountW-1:0] used_i,
    input logic                                shared_open_i,
    input logic [Cfg.NumHosts-1:0]             offer_valid_i
);

  logic at_max;

  // Find a host at its limit
  always_comb begin
    at_max = 1'b0;
    for (int unsigned h = 0; h < Cfg.NumHosts; h++) begin
      if (32'(used_i[h]) == Cfg.TrkHostMax) at_max = 1'b1;
    end
  end

  host_at_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) at_max);
  shared_pool_closed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !shared_open_i);
  no_offer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) offer_valid_i == '0);

endmodule
