// Layout top of the sparing engine

module hf_pnr_sparing
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_rt_cfg_t rt_cfg_i,

    // Start from the error manager
    input  logic          spare_valid_i,
    input  hf_spare_req_t spare_i,
    output logic          spare_ready_o,

    // Background ports of the subchannels
    output logic        [Cfg.NumSubch-1:0]                bg_valid_o,
    output hf_bg_req_t  [Cfg.NumSubch-1:0]                bg_o,
    input  logic        [Cfg.NumSubch-1:0]                bg_ready_i,
    input  logic        [Cfg.NumSubch-1:0]                done_valid_i,
    input  hf_bg_done_t [Cfg.NumSubch-1:0]                done_i,
    output logic        [Cfg.NumSubch-1:0]                unlock_valid_o,
    output logic        [Cfg.NumSubch-1:0][HF_WCTX_W-1:0] unlock_wctx_o,

    // Rank state
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]                        spared_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0][   HF_RANK_LINE_W-1:0] watermark_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0][HF_SPARE_WINDOW_W-1:0] window_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]                        busy_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]                        stopped_o,

    // Events to the error manager
    output logic      event_valid_o,
    output hf_event_t event_o
);

  hf_sparing #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rt_cfg_i      (rt_cfg_i),
      .spare_valid_i (spare_valid_i),
      .spare_i       (spare_i),
      .spare_ready_o (spare_ready_o),
      .bg_valid_o    (bg_valid_o),
      .bg_o          (bg_o),
      .bg_ready_i    (bg_ready_i),
      .done_valid_i  (done_valid_i),
      .done_i        (done_i),
      .unlock_valid_o(unlock_valid_o),
      .unlock_wctx_o (unlock_wctx_o),
      .spared_o      (spared_o),
      .watermark_o   (watermark_o),
      .window_o      (window_o),
      .busy_o        (busy_o),
      .stopped_o     (stopped_o),
      .event_valid_o (event_valid_o),
      .event_o       (event_o)
  );

endmodule
