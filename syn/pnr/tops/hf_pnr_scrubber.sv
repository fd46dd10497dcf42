// Layout top of the scrubber

module hf_pnr_scrubber
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG,
    localparam int unsigned DemandDepth = 8,
    localparam int unsigned CountW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_rt_cfg_t rt_cfg_i,

    input logic         [Cfg.NumSubch-1:0] rec_valid_i,
    input hf_corr_rec_t [Cfg.NumSubch-1:0] rec_i,

    // Background ports of the subchannels
    output logic        [Cfg.NumSubch-1:0] bg_valid_o,
    output hf_bg_req_t  [Cfg.NumSubch-1:0] bg_o,
    input  logic        [Cfg.NumSubch-1:0] bg_ready_i,
    input  logic        [Cfg.NumSubch-1:0] done_valid_i,
    input  hf_bg_done_t [Cfg.NumSubch-1:0] done_i,

    // Status per subchannel
    output logic [Cfg.NumSubch-1:0][HF_SUB_LINE_W-1:0] patrol_o,
    output logic [Cfg.NumSubch-1:0][       CountW-1:0] done_count_o,
    output logic [Cfg.NumSubch-1:0][       CountW-1:0] written_count_o,
    output logic [Cfg.NumSubch-1:0][       CountW-1:0] err_count_o,
    output logic [Cfg.NumSubch-1:0][       CountW-1:0] drop_count_o
);

  hf_scrubber #(
      .Cfg        (Cfg),
      .DemandDepth(DemandDepth)
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rt_cfg_i       (rt_cfg_i),
      .rec_valid_i    (rec_valid_i),
      .rec_i          (rec_i),
      .bg_valid_o     (bg_valid_o),
      .bg_o           (bg_o),
      .bg_ready_i     (bg_ready_i),
      .done_valid_i   (done_valid_i),
      .done_i         (done_i),
      .patrol_o       (patrol_o),
      .done_count_o   (done_count_o),
      .written_count_o(written_count_o),
      .err_count_o    (err_count_o),
      .drop_count_o   (drop_count_o)
  );

endmodule
