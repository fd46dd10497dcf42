// Firewall take gate cover points

module hf_cover_firewall
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    parameter int unsigned CountW = 9
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              take_want_i,
    input logic              offer_valid_i,
    input logic              take_ok_i,
    input logic [CountW-1:0] waiting_i
);

  closed_at_reserved :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_want_i && offer_valid_i && !take_ok_i && 32'(waiting_i) >= Cfg.TrkReserved);

endmodule
