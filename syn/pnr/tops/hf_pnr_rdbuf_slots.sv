// Layout top of the return slots

module hf_pnr_rdbuf_slots
  import hf_pkg::*;
  import hf_rdbuf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI read data
    input  logic      r_valid_i,
    input  hf_axi_r_t r_i,
    output logic      r_ready_o,

    // Read records from the scheduler
    input logic                        rd_issue_valid_i,
    input logic        [HF_RCTX_W-1:0] rd_issue_ctx_i,
    input hf_rd_meta_t                 rd_issue_meta_i,

    input logic [Cfg.NumHosts-1:0] host_retire_i,

    // Captured beats to the fast check
    output logic    chk_in_valid_o,
    output chk_in_t chk_in_o,

    // Fast check result of every line
    input logic      chk_valid_i,
    input chk_line_t chk_i,

    // Lines to and from the corrector
    output logic      corr_in_valid_o,
    input  logic      corr_in_ready_i,
    output corr_in_t  corr_in_o,
    input  logic      corr_out_valid_i,
    input  corr_out_t corr_out_i,

    // Corrected, uncorrectable and AXI error lines
    output logic         rec_valid_o,
    output hf_corr_rec_t rec_o,

    // Final slots in arrival order
    output logic   release_valid_o,
    output order_t release_o,

    // Slot read port
    input  logic                        slot_re_i,
    input  logic        [HF_RCTX_W-1:0] slot_raddr_i,
    output slot_word_t                  slot_rdata_o,
    output hf_line_st_e                 slot_state_o,
    output logic                        slot_failed_only_o
);

  hf_rdbuf_slots #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .r_valid_i         (r_valid_i),
      .r_i               (r_i),
      .r_ready_o         (r_ready_o),
      .rd_issue_valid_i  (rd_issue_valid_i),
      .rd_issue_ctx_i    (rd_issue_ctx_i),
      .rd_issue_meta_i   (rd_issue_meta_i),
      .host_retire_i     (host_retire_i),
      .chk_in_valid_o    (chk_in_valid_o),
      .chk_in_o          (chk_in_o),
      .chk_valid_i       (chk_valid_i),
      .chk_i             (chk_i),
      .corr_in_valid_o   (corr_in_valid_o),
      .corr_in_ready_i   (corr_in_ready_i),
      .corr_in_o         (corr_in_o),
      .corr_out_valid_i  (corr_out_valid_i),
      .corr_out_i        (corr_out_i),
      .rec_valid_o       (rec_valid_o),
      .rec_o             (rec_o),
      .release_valid_o   (release_valid_o),
      .release_o         (release_o),
      .slot_re_i         (slot_re_i),
      .slot_raddr_i      (slot_raddr_i),
      .slot_rdata_o      (slot_rdata_o),
      .slot_state_o      (slot_state_o),
      .slot_failed_only_o(slot_failed_only_o)
  );

endmodule
