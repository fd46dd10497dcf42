// Layout top of the firewall

module hf_pnr_firewall
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Decoded requests
    input  logic     in_valid_i,
    input  hf_pipe_t in_i,
    output logic     in_ready_o,

    // Port retiring its work, and requests held here
    input  logic flush_i,
    output logic busy_o,

    // Permission copy updates from the pool map
    input logic                      perm_wr_valid_i,
    input logic [HF_PERM_ADDR_W-1:0] perm_wr_addr_i,
    input logic [HF_PERM_WORD_W-1:0] perm_wr_data_i,
    input logic [HF_PERM_WORD_W-1:0] perm_wr_mask_i,
    input logic                      revoke_valid_i,
    input logic [      HF_EXT_W-1:0] revoke_ext_i,

    // Tag lookup for the stale check
    output logic [HF_TAG_W-1:0] chk_tag_o,
    input  logic [HF_GEN_W-1:0] chk_gen_i,
    input  logic                chk_busy_i,

    // Tracker allocation
    input  logic                  rsp_back_i,
    input  logic                  rsp_open_i,
    input  logic                  trk_offer_valid_i,
    input  logic [HF_ENTRY_W-1:0] trk_offer_entry_i,
    output logic                  trk_take_o,
    output logic [ HF_DATA_W-1:0] trk_take_data_o,
    output logic [ HF_MASK_W-1:0] trk_take_mask_o,

    // Entry bound to the tag
    output logic                  bind_valid_o,
    output logic [  HF_TAG_W-1:0] bind_tag_o,
    output logic [  HF_GEN_W-1:0] bind_gen_o,
    output logic [HF_ENTRY_W-1:0] bind_entry_o,

    // Subchannel queue push
    input  logic     [Cfg.NumSubch-1:0] q_ready_i,
    output logic                        q_push_o,
    output logic     [  HF_SUBCH_W-1:0] q_subch_o,
    output hf_desc_t                    q_desc_o,

    // Error response
    output logic        err_valid_o,
    output hf_err_rsp_t err_o,
    input  logic        err_ready_i,

    // Violation record
    output logic     viol_valid_o,
    output hf_viol_t viol_o
);

  // Tie the slice number as the top does, so host 0 is laid out
  hf_firewall #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .host_id_i        ('0),
      .in_valid_i       (in_valid_i),
      .in_i             (in_i),
      .in_ready_o       (in_ready_o),
      .flush_i          (flush_i),
      .busy_o           (busy_o),
      .perm_wr_valid_i  (perm_wr_valid_i),
      .perm_wr_addr_i   (perm_wr_addr_i),
      .perm_wr_data_i   (perm_wr_data_i),
      .perm_wr_mask_i   (perm_wr_mask_i),
      .revoke_valid_i   (revoke_valid_i),
      .revoke_ext_i     (revoke_ext_i),
      .chk_tag_o        (chk_tag_o),
      .chk_gen_i        (chk_gen_i),
      .chk_busy_i       (chk_busy_i),
      .rsp_back_i       (rsp_back_i),
      .rsp_open_i       (rsp_open_i),
      .trk_offer_valid_i(trk_offer_valid_i),
      .trk_offer_entry_i(trk_offer_entry_i),
      .trk_take_o       (trk_take_o),
      .trk_take_data_o  (trk_take_data_o),
      .trk_take_mask_o  (trk_take_mask_o),
      .bind_valid_o     (bind_valid_o),
      .bind_tag_o       (bind_tag_o),
      .bind_gen_o       (bind_gen_o),
      .bind_entry_o     (bind_entry_o),
      .q_ready_i        (q_ready_i),
      .q_push_o         (q_push_o),
      .q_subch_o        (q_subch_o),
      .q_desc_o         (q_desc_o),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o),
      .err_ready_i      (err_ready_i),
      .viol_valid_o     (viol_valid_o),
      .viol_o           (viol_o)
  );

endmodule
